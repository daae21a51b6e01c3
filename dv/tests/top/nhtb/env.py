"""Testbench environment: clock, reset, the four slaves, the stream sink, the host and the checks."""

import logging
import random
from collections import Counter

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer, with_timeout
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiBus, AxiLiteBus, AxiLiteMaster, AxiStreamBus, AxiWriteBus

from nh_model import (FP8_CLASSES, ErrorRecord, Fmt, JobDesc, JobModel, Opcode, Reason, SparseMemory, TableDesc,
                      check_log_groups, fp8_class, log_group)

from . import cover, regs
from .ctrl import CtrlReadSlave, FaultList, LoggedTarget, WriteSlave
from .hbm import Hbm, held_number
from .scoreboard import Scoreboard
from .stream import StreamSink

PERIOD_PS = 2500
ADDR_W = 48
CTRL_ID_W = 12
REG_TIMEOUT_CYCLES = 2000
CACHE_READY_CYCLES = 2000
# Handshake inputs, held low until the bus models take them over
IDLE_INPUTS = [
    "s_axil_awvalid", "s_axil_wvalid", "s_axil_bready", "s_axil_arvalid", "s_axil_rready",
    "m_ctrl_awready", "m_ctrl_wready", "m_ctrl_bvalid", "m_ctrl_arready", "m_ctrl_rvalid",
    "m_out_awready", "m_out_wready", "m_out_bvalid", "m_axis_tready",
]
# Bits of the bench's fp8_checked input, one per cover point cp_fp8_<format>_<class>
FP8_COVER = [(fmt, name) for fmt in (Fmt.FP8_E4M3, Fmt.FP8_E5M2) for name in FP8_CLASSES[fmt]]
LOGGED_REASONS = [r for r in Reason if r not in (Reason.NONE, Reason.LATE_RESPONSE)]
LOG_ENTRIES = 32
COUNTER_MASK = 0xFFFF_FFFF


class TbError(AssertionError):
    pass


def ns_to_cycles(time_ns):
    return time_ns * 1000 / PERIOD_PS


class Env:
    def __init__(self, dut, seed, max_cycles):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed)
        self.mem = SparseMemory()
        self.model = JobModel(self.mem)
        self.max_cycles = max_cycles
        self.failures = []

        # Host state
        self.tables = {}
        self.queues = {}
        self.next_free = 0x0000_1000_0000
        self.expected_errors = []
        self.optional_errors = []
        self.expected_late = (0, 0)
        # RAM -> (least ECC_SINGLE, least ECC_DOUBLE, most ECC_DOUBLE); zero for all others
        self.expected_ecc = {}
        # RAMs whose ECC_SINGLE must equal the least count exactly
        self.exact_single = set()
        self.logged_total = Counter()
        self.dropped_total = 0
        self.records = []
        # Ordered groups of the log that a check could not settle, for the test's log
        self.open_groups = 0
        self.doorbell_cycles = []
        self.reset_cycles = []
        # Expected CACHE_HIT + CACHE_MISS per queue, once a test asks for the count
        self.lookups = None
        self.cache_seen = {}
        # prefetch.Hints of a test that submits PREFETCH commands
        self.hints = None
        # RAMs whose ECC counters a check reads: the update buffer (RAM 9) once a test runs UPDATEs
        self.ecc_rams = 9

        # Control-read faults (see ctrl.Fault), each used once unless it says otherwise
        self.ctrl_faults = FaultList()
        self.ctrl_latency = (0, 0)
        self.ctrl_reads = []
        self.ctrl_dropped = []
        self.ctrl_delayed = []

        cocotb.start_soon(Clock(dut.clk, PERIOD_PS, unit="ps").start())
        dut.rst_n.value = 0
        for name in IDLE_INPUTS:
            getattr(dut, name).value = 0
        dut.fp8_checked.value = 0
        # Element classes seen in each FP8 format, for the test's log
        self.fp8_seen = Counter()
        dut.delta_cover.value = 0
        # The bench counts cycles from the first edge after this
        dut.cycle_start.value = 1
        dut.watchdog_at.value = max_cycles
        cocotb.start_soon(self._start_count())
        cocotb.start_soon(self._watchdog_loop())
        cocotb.start_soon(self._protocol_loop())

        self._pause_task = None
        self._ctrl_releases = []
        self._ctrl_released = held_number(dut.ctrl_ar_release, CTRL_ID_W)

    def _start_models(self):
        dut = self.dut
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk)
        ctrl_bus = AxiBus.from_prefix(dut, "m_ctrl")
        self.ctrl_read = CtrlReadSlave(self, ctrl_bus.read, dut.clk, dut.rst_n, PERIOD_PS)
        self.scoreboard = Scoreboard(self)
        self.ctrl_target = LoggedTarget(self, "control", lambda *a: self.scoreboard.on_ctrl_write(*a))
        self.ctrl_write = WriteSlave(ctrl_bus.write, dut.clk, dut.rst_n, self.ctrl_target, PERIOD_PS)
        self.out_target = LoggedTarget(self, "output", lambda *a: self.scoreboard.on_out_write(*a))
        self.out_write = WriteSlave(AxiWriteBus.from_prefix(dut, "m_out"), dut.clk, dut.rst_n, self.out_target,
                                    PERIOD_PS)
        self.axis = StreamSink(AxiStreamBus.from_prefix(dut, "m_axis"), dut.clk, dut.rst_n,
                                  reset_active_level=False)
        self.hbm = Hbm(self, dut)
        for name in ("s_axil", "m_ctrl", "m_out", "m_axis"):
            logging.getLogger(f"cocotb.{dut._name}.{name}").setLevel(logging.WARNING)
        cocotb.start_soon(self._write_response_loop())
        cocotb.start_soon(self._stream_loop())

    @classmethod
    async def create(cls, dut, seed=1, max_cycles=200_000, backpressure=0.0):
        env = cls(dut, seed, max_cycles)
        # The bus models read the outputs from their first edge on. A design
        # that starts from x has known outputs only after an edge under reset,
        # so the models start after two.
        await ClockCycles(dut.clk, 2)
        env._start_models()
        env.set_backpressure(backpressure)
        await env.reset()
        return env

    # Failures

    def fail(self, message):
        self.failures.append(message)
        self.dut._log.error(message)
        raise TbError(message)

    # Bench events

    @property
    def cycle(self):
        """Clock edges since the environment was made."""
        return int(self.dut.cycle.value)

    async def _start_count(self):
        # Held for two edges, because the clock may start with an edge that
        # comes before the bench sees cycle_start
        await ClockCycles(self.dut.clk, 2)
        self.dut.cycle_start.value = 0

    async def _watchdog_loop(self):
        # The watchdog counts once the bench has seen cycle_start
        await ClockCycles(self.dut.clk, 3)
        if not int(self.dut.watchdog.value):
            await RisingEdge(self.dut.watchdog)
        self.fail(f"watchdog: test still running after {self.max_cycles} cycles")

    async def _protocol_loop(self):
        # The counts start at zero once the bench's initial blocks have run
        await RisingEdge(self.dut.clk)
        errors = self.dut.protocol_errors
        while not int(errors.value):
            await errors.value_change
        self.fail(f"{int(errors.value)} protocol violations (see the simulator log)")

    async def _write_response_loop(self):
        """Output write responses, with the address of the burst that each ends."""
        ended = self.dut.out_b_ended
        count = 0
        await RisingEdge(self.dut.clk)
        while True:
            await ended.value_change
            value = int(ended.value)
            if value >> ADDR_W in (0, count):
                count = value >> ADDR_W
                continue
            if value >> ADDR_W != count + 1:
                self.fail("more than one output write response in one cycle")
            count = value >> ADDR_W
            self.scoreboard.on_out_bresp(get_sim_time("ns"), value & ((1 << ADDR_W) - 1))

    async def idle(self, cycles):
        """Let about this many cycles pass. ClockCycles wakes Python at every
        edge, which in a long wait costs as much as the model, so we wait on
        a timer and then for the next edge."""
        if cycles > 1:
            await Timer((cycles - 1) * PERIOD_PS, "ps")
        await RisingEdge(self.dut.clk)

    def release_ctrl_id(self, rid):
        """End a control read that is answered with nothing, one a cycle."""
        self._ctrl_releases.append(rid)
        if len(self._ctrl_releases) == 1:
            cocotb.start_soon(self._release_loop())

    async def _release_loop(self):
        while self._ctrl_releases:
            self._ctrl_released = (self._ctrl_released + 1) & 0xFFFF_FFFF
            self.dut.ctrl_ar_release.value = (self._ctrl_released << CTRL_ID_W) | self._ctrl_releases[0]
            await RisingEdge(self.dut.clk)
            self._ctrl_releases.pop(0)

    async def _stream_loop(self):
        while True:
            frame = await self.axis.recv(compact=False)
            self.scoreboard.on_packet(frame)

    # Backpressure and latency

    def set_backpressure(self, probability):
        """Random stalls on every channel the testbench drives."""
        channels = (self.ctrl_read.ar_channel, self.ctrl_read.r_channel, self.ctrl_write.aw_channel,
                    self.ctrl_write.w_channel, self.ctrl_write.b_channel, self.out_write.aw_channel,
                    self.out_write.w_channel, self.out_write.b_channel, self.axis)
        # One task draws every channel's pause each cycle, where a pause
        # generator per channel would cost a task switch each
        if self._pause_task is not None:
            self._pause_task.cancel()
            self._pause_task = None
        for channel in channels:
            channel.pause = False
        if probability > 0:
            self._pause_task = cocotb.start_soon(self._pause_loop(channels, probability))
        self.hbm.set_backpressure(1 - probability, 1 - probability)
        self.ctrl_latency = (0, 8) if probability > 0 else (0, 0)

    async def _pause_loop(self, channels, probability):
        rng = self.rng
        edge = RisingEdge(self.dut.clk)
        while True:
            for channel in channels:
                channel.pause = rng.random() < probability
            await edge

    # Reset

    async def reset(self, cycles=16, wait_ready=True):
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles)
        self.dut.rst_n.value = 1
        self.reset_cycles.append(self.cycle)
        await RisingEdge(self.dut.clk)
        if wait_ready:
            await self.wait_cache_ready()

    async def wait_cache_ready(self):
        for _ in range(CACHE_READY_CYCLES // 16):
            if await self.read(regs.STATUS) & 1:
                return
            await self.idle(16)
        self.fail(f"STATUS.CACHE_READY not set {CACHE_READY_CYCLES} cycles after reset")

    # Registers

    async def _with_timeout(self, coroutine, what):
        try:
            return await with_timeout(coroutine, REG_TIMEOUT_CYCLES * PERIOD_PS, "ps")
        except cocotb.triggers.SimTimeoutError:
            self.fail(f"register {what} not answered within {REG_TIMEOUT_CYCLES} cycles")

    async def read(self, address, expect_resp=0):
        response = await self._with_timeout(self.axil.read(address, 4), f"read {address:#06x}")
        if int(response.resp) != expect_resp:
            self.fail(f"register read {address:#06x} gave RRESP {int(response.resp)}, expected {expect_resp}")
        return int.from_bytes(response.data, "little")

    async def write(self, address, value, expect_resp=0):
        # A doorbell counts from the cycle its write starts
        if address >= 0x1000 and (address - 0x1000) % 0x40 == regs.RING_TAIL:
            self.doorbell_cycles.append(self.cycle)
        response = await self._with_timeout(self.axil.write(address, (value & 0xFFFFFFFF).to_bytes(4, "little")),
                                            f"write {address:#06x}")
        if int(response.resp) != expect_resp:
            self.fail(f"register write {address:#06x} gave BRESP {int(response.resp)}, expected {expect_resp}")

    async def qread(self, queue, offset):
        return await self.read(regs.queue_reg(queue, offset))

    async def qwrite(self, queue, offset, value):
        await self.write(regs.queue_reg(queue, offset), value)

    # Memory

    def alloc(self, size, align=64, offset=0):
        address = (self.next_free + align - 1) // align * align + offset
        self.next_free = address + size + 64
        return address

    # Tables

    async def write_table(self, number, table, disable=False, check=True):
        for name, value in table.reg_words().items():
            await self.write(getattr(regs, name), value)
        await self.write(regs.TD_COMMIT, (number & 0x3F) | (int(disable) << 31))
        self.model.commit_table(number)
        valid = table.is_valid() and not disable
        self.tables[number] = table if valid else None
        if check:
            readback = await self.read(regs.TD_COMMIT)
            if not disable and readback & 0x13F != (number | (int(valid) << 8)):
                self.fail(f"TD_COMMIT reads {readback:#x} after committing table {number} (valid {valid})")
            bits = await self.read(regs.TD_VALID_HI if number >= 32 else regs.TD_VALID_LO)
            if (bits >> (number % 32)) & 1 != int(valid):
                self.fail(f"table {number} valid bit is {(bits >> (number % 32)) & 1}, expected {int(valid)}")

    def new_table(self, rows, dim, fmt, stride=None, base=None, fill=None, last_row=None):
        """Place a table in memory with random rows; returns its descriptor."""
        size = TableDesc(fmt=fmt, dim=dim).row_size
        stride = stride or size
        if base is None:
            base = self.alloc(rows * stride, 64, self.rng.choice([0, 4, 20, 36]))
        table = TableDesc(base=base, last_row=rows - 1 if last_row is None else last_row, stride=stride,
                          dim=dim, fmt=fmt)
        data = bytearray()
        for row in range(rows):
            data += fill(row) if fill else self.random_row(fmt, dim)
            data += bytes(stride - size)
        self.mem.write(base, bytes(data))
        return table

    def random_row(self, fmt, dim):
        rng = self.rng
        if fmt == 0:
            # Values of mixed exponents, so that rounding matters
            words = [((rng.getrandbits(1) << 31) | (rng.randint(110, 140) << 23) | rng.getrandbits(23))
                     for _ in range(dim)]
            return b"".join(w.to_bytes(4, "little") for w in words)
        if fmt in (1, 2):
            low, high = (5, 25) if fmt == 1 else (110, 140)
            shift = 10 if fmt == 1 else 7
            words = [((rng.getrandbits(1) << 15) | (rng.randint(low, high) << shift) | rng.getrandbits(shift))
                     for _ in range(dim)]
            return b"".join(w.to_bytes(2, "little") for w in words)
        if fmt in (5, 6):
            # Finite codes only. NaN and infinity rows are written by the tests that want them.
            top = 0x7E if fmt == 5 else 0x7B
            return bytes((rng.getrandbits(1) << 7) | rng.randint(0, top) for _ in range(dim))
        size = TableDesc(fmt=fmt, dim=dim).row_size
        body = bytes(rng.getrandbits(8) for _ in range(size - 8))
        scale = ((rng.randint(115, 125) << 23) | rng.getrandbits(23)).to_bytes(4, "little")
        bias = ((rng.getrandbits(1) << 31) | (rng.randint(115, 130) << 23) | rng.getrandbits(23)).to_bytes(4, "little")
        return body + scale + bias

    # Queues

    async def setup_queue(self, queue, log2_entries=6, weight=1, enable=True):
        ring = self.alloc(64 << log2_entries, 64)
        cpl = self.alloc(32 << log2_entries, 32)
        self.queues[queue] = {"ring": ring, "cpl": cpl, "log2": log2_entries, "tail": 0, "consumed": 0}
        self.scoreboard.set_cpl_ring(queue, cpl, log2_entries)
        await self.qwrite(queue, regs.RING_BASE_LO, ring & 0xFFFFFFFF)
        await self.qwrite(queue, regs.RING_BASE_HI, ring >> 32)
        await self.qwrite(queue, regs.RING_SIZE, log2_entries)
        await self.qwrite(queue, regs.CPL_BASE_LO, cpl & 0xFFFFFFFF)
        await self.qwrite(queue, regs.CPL_BASE_HI, cpl >> 32)
        await self.qwrite(queue, regs.CPL_SIZE, log2_entries)
        await self.qwrite(queue, regs.WEIGHT, weight)
        if enable:
            await self.qwrite(queue, regs.QCTRL, regs.QCTRL_ENABLE)

    async def set_cache_ways(self, queue, ways):
        await self.qwrite(queue, regs.CACHE_WAYS, ways)

    async def cache_counts(self, queue):
        """CACHE_HIT and CACHE_MISS of a queue."""
        return await self.read(regs.cache_hit(queue)), await self.read(regs.cache_miss(queue))

    async def count_lookups(self):
        """Compare, at every check from now on, CACHE_HIT + CACHE_MISS of each queue with the sector
        lookups of its jobs in the model. Call again after a test clears a counter."""
        self.lookups = {}
        for queue in range(8):
            hit, miss = await self.cache_counts(queue)
            self.lookups[queue] = (hit + miss) & COUNTER_MASK
            self.cache_seen[queue] = (hit, miss)

    async def _check_lookups(self, jobs):
        problems = []
        for job in jobs:
            if job.ended_early or job.matched is None:
                problems.append(f"{job.label}: its sector lookups are not known, so CACHE_HIT and CACHE_MISS "
                                f"of queue {job.queue} cannot be checked")
                continue
            self.lookups[job.queue] = (self.lookups[job.queue] + job.matched.sectors) & COUNTER_MASK
        for queue in range(8):
            hit, miss = await self.cache_counts(queue)
            self.cache_seen[queue] = (hit, miss)
            if (hit + miss) & COUNTER_MASK != self.lookups[queue]:
                problems.append(f"queue {queue}: CACHE_HIT {hit} + CACHE_MISS {miss} is not the "
                                f"{self.lookups[queue]} sector lookups expected")
                self.lookups[queue] = (hit + miss) & COUNTER_MASK
        return problems

    # Jobs

    def job_arrays(self, bags, idx64=False, weights=False, code_bytes=0):
        """Write offsets, indices and weights for a list of bags of indices; returns their addresses.

        With code_bytes the bags hold delta codes of that size instead of indices.
        """
        size = 8 if idx64 else 4
        index_size = code_bytes or size
        offsets = [0]
        for bag in bags:
            offsets.append(offsets[-1] + len(bag))
        indices = [i for bag in bags for i in bag]
        offsets_at = self.alloc(size * len(offsets), 64, self.rng.choice([0, size, 32]))
        shifts = [0, index_size, 3 * index_size, 32] if code_bytes else [0, size, 32]
        indices_at = self.alloc(index_size * max(len(indices), 1), 64, self.rng.choice(shifts))
        self.mem.write(offsets_at, b"".join((o & ((1 << 8 * size) - 1)).to_bytes(size, "little") for o in offsets))
        self.mem.write(indices_at, b"".join((i & ((1 << 8 * index_size) - 1)).to_bytes(index_size, "little")
                                            for i in indices))
        weights_at = 0
        if weights:
            weights_at = self.alloc(4 * max(len(indices), 1), 64, self.rng.choice([0, 4, 32]))
            values = weights if isinstance(weights, list) else [
                ((self.rng.getrandbits(1) << 31) | (self.rng.randint(118, 130) << 23) | self.rng.getrandbits(23))
                for _ in indices]
            self.mem.write(weights_at, b"".join(v.to_bytes(4, "little") for v in values))
        return offsets_at, indices_at, weights_at

    def output_area(self, desc, table):
        """Place the job's output rows and fill the area with a marker, so untouched bytes can be checked."""
        elem = 4 if desc.out_fmt == 0 else 2
        size = table.dim * elem
        if not desc.out_stride:
            desc.out_stride = size + self.rng.choice([0, 0, 4, 60, 64])
        if not desc.out_base:
            desc.out_base = self.alloc(max(desc.bags, 1) * desc.out_stride, 64, self.rng.choice([0, 4, 12, 40]))
        self.mem.write(desc.out_base, bytes([0xA5]) * (max(desc.bags, 1) * desc.out_stride))

    def make_job(self, table_number, bags, tag, pool=0, out_fmt=0, dest=0, idx64=0, skip=0, weights=None,
                 bases=None, code_w=0, **fields):
        """A job descriptor with its arrays in memory. With bases (one unsigned 32-bit base per bag) the
        job is a delta job and bags holds its codes of size CODE_W."""
        table = self.tables.get(table_number)
        has_weights = weights is not None
        delta = bases is not None
        code_bytes = {0: 1, 1: 2}.get(code_w, 4) if delta else 0
        offsets, indices, weights_at = self.job_arrays(bags, idx64, weights if has_weights else False, code_bytes)
        desc = JobDesc(opcode=1, table=table_number, pool=pool, out_fmt=out_fmt, dest=dest, idx64=idx64, skip=skip,
                       has_weights=int(has_weights), tag=tag, bags=len(bags), offsets=offsets, indices=indices,
                       weights=weights_at)
        if delta:
            desc.delta = 1
            desc.code_w = code_w
            desc.bases = self.alloc(4 * max(len(bases), 1), 64, self.rng.choice([0, 4, 28, 32]))
            self.mem.write(desc.bases, b"".join((b & 0xFFFF_FFFF).to_bytes(4, "little") for b in bases))
        for name, value in fields.items():
            setattr(desc, name, value)
        if dest == 0 and table is not None:
            self.output_area(desc, table)
        return desc

    def expect_result(self, queue, desc, table_reason=Reason.TABLE_INVALID, write_failures=None):
        return self.model.run(desc, queue, self.tables.get(desc.table), table_reason,
                              write_failures=write_failures)

    async def submit(self, queue, desc, results=None, early=None, ring=True):
        """Put one descriptor in the queue's ring and ring the doorbell; returns the expectation."""
        if results is None:
            results = [self.expect_result(queue, desc)]
        job = self.scoreboard.expect(queue, results, early)
        state = self.queues[queue]
        self.mem.write(state["ring"] + 64 * (state["tail"] % (1 << state["log2"])), desc.encode())
        state["tail"] += 1
        if ring:
            await self.qwrite(queue, regs.RING_TAIL, state["tail"] & 0xFFFF)
        return job

    async def ring_doorbells(self):
        for queue, state in self.queues.items():
            await self.qwrite(queue, regs.RING_TAIL, state["tail"] & 0xFFFF)

    async def wait_jobs(self, max_cycles=100_000, poll=64):
        """Wait for every expected completion record, consuming records as they arrive."""
        start = self.cycle
        while True:
            await self.consume_records()
            waiting = self.scoreboard.waiting()
            if not waiting:
                # The last record can land while CPL_HEAD is being written
                await self.consume_records()
                return
            if self.cycle - start > max_cycles:
                self.fail(f"no completion record after {max_cycles} cycles for {len(waiting)} jobs: "
                          + ", ".join(job.label for job in waiting[:8]))
            await self.idle(poll)

    async def consume_records(self):
        for queue, state in self.queues.items():
            seen = self.scoreboard.records_seen[queue]
            if seen != state["consumed"]:
                state["consumed"] = seen
                await self.qwrite(queue, regs.CPL_HEAD, seen & 0xFFFF)

    # Error log and counters

    async def drain_error_log(self):
        records = []
        count = await self.read(regs.ELOG_COUNT)
        if count > 32:
            self.fail(f"ELOG_COUNT reads {count}, above the 32 records the log holds")
        for number in range(count):
            head = [await self.read(address) for address in (regs.ELOG_HEAD0, regs.ELOG_HEAD1, regs.ELOG_HEAD2,
                                                               regs.ELOG_HEAD3)]
            record, ecc, valid = ErrorRecord.from_head(*head)
            if not valid:
                self.fail(f"error log record {number} of {count} has VALID clear")
            records.append((record, ecc))
            await self.write(regs.ELOG_POP, 0)
        if count:
            left = await self.read(regs.ELOG_COUNT)
            head1 = await self.read(regs.ELOG_HEAD1)
            if left and not head1 >> 31:
                self.fail("ELOG_HEAD1.VALID is clear while ELOG_COUNT is not zero")
        return records

    async def read_counters(self):
        return [await self.read(regs.err_count(reason)) for reason in range(32)]

    def check_error_records(self, records, required, optional, overflow, groups=None, whole=False):
        """Logged records against the expected ones; returns a list of problems.

        records are the ones held, oldest first, and overflow the ones dropped
        since the log was last emptied. groups maps each ordered group of the
        log that the run settles to its records in order. With whole, records
        is everything the log held when it was drained, so a log that dropped
        records must have been full.
        """
        problems = []
        required = list(required)
        optional = list(optional)
        held = []
        for record, ecc in records:
            if ecc:
                continue
            held.append(record)
            for pool in (required, optional):
                match = next((e for e in pool if _matches(e, record)), None)
                if match is not None:
                    pool.remove(match)
                    break
            else:
                problems.append(f"unexpected error record {record}")
        if overflow == 0 and required:
            problems.append(f"{len(required)} expected error records missing, first {required[0]}")
        elif len(required) > overflow:
            problems.append(f"{len(required)} expected error records missing with {overflow} dropped")
        elif overflow > len(required) + len(optional):
            problems.append(f"{overflow} records dropped, but only {len(required) + len(optional)} expected "
                            f"ones are not in the log")
        if whole and overflow and len(records) != LOG_ENTRIES:
            problems.append(f"the log dropped {overflow} records but held {len(records)}, not {LOG_ENTRIES}")
        problems += check_log_groups(held, groups or {}, first=whole)
        return problems

    def _expected_records(self, jobs):
        required = list(self.expected_errors)
        optional = list(self.optional_errors)
        self.expected_errors.clear()
        self.optional_errors.clear()
        # Ordered groups of the log, kept only where the run fixes every record of the group
        groups = {}
        owners = {}
        unsettled = {log_group(record) for record in required + optional}
        for job in jobs:
            if job.ended_early:
                # Bags before the first open one ran in full; rows of open bags may have been issued
                required.append(ErrorRecord(job.early.reason, job.queue, job.desc.tag, 0, job.desc.table,
                                            job.record.index))
                settled = []
                for bag in job.results[0].bags[:job.record.bags_out]:
                    if bag.bag < job.first_open:
                        required.extend(bag.errors)
                        settled.extend(bag.errors)
                    else:
                        optional.extend(bag.errors)
                        unsettled.update(log_group(record) for record in bag.errors)
            elif job.desc.opcode == Opcode.PREFETCH:
                # The order of a command's skip records is not specified
                primary = job.matched if job.matched is not None else job.results[0]
                required += primary.errors
                unsettled.update(log_group(record) for record in primary.errors)
                continue
            else:
                # The records of the result that the outputs and completion record matched are required
                primary = job.matched if job.matched is not None else job.results[0]
                required += primary.errors
                settled = primary.errors
                for other in job.results:
                    if other is primary:
                        continue
                    optional += other.errors
                    unsettled.update(log_group(record) for record in other.errors)
            for record in settled:
                key = log_group(record)
                if key is None:
                    continue
                # A bag's key is made of its queue, tag and bag, so a tag used by two jobs leaves it open
                if key[0] != "dispatch" and owners.setdefault(key, id(job)) != id(job):
                    unsettled.add(key)
                groups.setdefault(key, []).append(record)
        for key in unsettled:
            groups.pop(key, None)
        self.open_groups += len(unsettled - {None})
        return required, optional, groups

    async def check(self, final=False, max_cycles=100_000, settle=200, records=None):
        """Wait for the jobs, then compare outputs, records, error log and counters with the model."""
        await self.wait_jobs(max_cycles)
        if self.hints is not None:
            # Hint records follow the hand-off completion, so the log is read once the unit is idle
            await self.hints.wait_idle()
        await self.idle(settle)
        before = {id(job) for jobs in self.scoreboard.jobs.values() for job in jobs if job.checked}
        problems = self.scoreboard.check(final)
        checked = [job for jobs in self.scoreboard.jobs.values() for job in jobs
                   if job.checked and id(job) not in before]
        required, optional, groups = self._expected_records(checked)
        await self.cover_fp8(checked)

        whole = records is None
        if whole:
            records = await self.drain_error_log()
        overflow = await self.read(regs.ELOG_OVERFLOW)
        if overflow:
            await self.write(regs.ELOG_OVERFLOW, 0)
        self.records = records
        problems += self.check_error_records(records, required, optional, overflow, groups, whole)
        if self.lookups is not None:
            problems += await self._check_lookups(checked)

        # Counters count every event, logged or dropped
        self.logged_total.update(record.reason for record, ecc in records)
        self.dropped_total += overflow
        counters = await self.read_counters()
        if self.dropped_total == 0:
            for reason in LOGGED_REASONS:
                if counters[reason] != self.logged_total[reason]:
                    problems.append(f"ERR_COUNT[{reason.name}] is {counters[reason]}, "
                                    f"{self.logged_total[reason]} records were logged")
        else:
            total = sum(counters[r] for r in LOGGED_REASONS)
            if total != sum(self.logged_total.values()) + self.dropped_total:
                problems.append(f"counters add up to {total}, {sum(self.logged_total.values())} records logged "
                                f"and {self.dropped_total} dropped")
        low, high = self.expected_late
        if not low <= counters[Reason.LATE_RESPONSE] <= high:
            problems.append(f"ERR_COUNT[LATE_RESPONSE] is {counters[Reason.LATE_RESPONSE]}, "
                            f"expected {low} to {high}")
        for ram in range(self.ecc_rams):
            single, double = await self.read(regs.ecc_single(ram)), await self.read(regs.ecc_double(ram))
            low_single, low_double, high_double = self.expected_ecc.get(ram, (0, 0, 0))
            exact = low_single == 0 or ram in self.exact_single
            if single < low_single or (exact and single != low_single):
                problems.append(f"ECC_SINGLE[{ram}] is {single}, expected {'' if exact else 'at least '}"
                                f"{low_single}")
            if not low_double <= double <= high_double:
                problems.append(f"ECC_DOUBLE[{ram}] is {double}, expected {low_double} to {high_double}")
        if int(self.dut.protocol_errors.value):
            problems.append(f"{int(self.dut.protocol_errors.value)} protocol violations (see the simulator log)")
        self.counters = counters
        if problems:
            for problem in problems[:40]:
                self.dut._log.error(problem)
            self.fail(f"{len(problems)} problems, first: {problems[0]}")
        await cover.raise_points(self, checked)

    async def cover_fp8(self, jobs):
        """Report the FP8 element classes pooled by jobs that matched the model, for one edge."""
        mask = 0
        for job in jobs:
            result = job.matched
            if result is None or job.ended_early or result.table is None or result.table.fmt not in FP8_CLASSES:
                continue
            table = result.table
            for bag in result.bags:
                if bag.poisoned:
                    continue
                for index in bag.pooled:
                    for code in self.mem.read(table.row_address(index), table.dim):
                        key = (Fmt(table.fmt), fp8_class(table.fmt, code))
                        self.fp8_seen[key] += 1
                        mask |= 1 << FP8_COVER.index(key)
        if mask:
            self.dut.fp8_checked.value = mask
            await RisingEdge(self.dut.clk)
            self.dut.fp8_checked.value = 0

    async def finish(self, **kwargs):
        await self.check(final=True, **kwargs)


def _matches(expected, record):
    for name in ("reason", "queue", "tag", "bag", "table", "index", "row_bag"):
        value = getattr(expected, name)
        if value is not None and value != getattr(record, name):
            return False
    return True
