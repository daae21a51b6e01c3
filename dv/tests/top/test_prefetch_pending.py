"""PREFETCH commands of several queues pending at once behind a running one, at the top."""

from dataclasses import dataclass

import cocotb
from cocotb.triggers import ClockCycles

from nh_model import Fmt
from nhtb import regs
from nhtb.common import tag_counter, wait_until
from nhtb.ctrl import Fault
from nhtb.env import Env
from nhtb.prefetch import (SECTOR, Hints, hint_table, list_read, make_prefetch, pf_busy, read_pf_counters, reads_in,
                           row_sectors, wait_pf_idle)
from nhtb.resources import check_idle_resources

TABLE_ROWS = 1024
OUT_OF_RANGE = (TABLE_ROWS, TABLE_ROWS + 77, -1, -(1 << 31))
# Few hint reads are outstanding at this latency, so no hint lookup meets the MSHR reserve
LATENCY = (20, 60)
# The running command's list read that holds this position is held until the test releases it. A list
# read holds at most 128 int32 rows, so some rows always come before the held one.
RUNNING_ROWS = 200
RUNNING_HOLD = 160
# A command that has more behind it gets its first row's read answered this late, so that it is still
# running when the counters are read
ROW_HOLD = 500
# Held reads stay well inside this control watchdog
CTRL_LIMIT = 20_000
HANDOFF_CYCLES = 2000
PHASE_CYCLES = 3000
# Counts reach their counters within four cycles
SETTLE = 32
RUNNING = 0


@dataclass(eq=False)
class Command:
    name: str
    queue: int
    number: int
    table: object
    rows: list
    desc: object
    job: object = None
    # Sector of the first row, whose read is answered ROW_HOLD cycles late
    delayed: int = None

    def __str__(self):
        return f"{self.name} (queue {self.queue}, tag {self.desc.tag:#x})"

    @property
    def hint(self):
        return self.job.results[0].prefetch

    def looked_up(self, below=None):
        return [row for position, row in self.hint.looked_up if below is None or position < below]

    def skipped(self, below=None):
        return [position for position in self.hint.skipped if below is None or position < below]

    @property
    def region(self):
        """Sectors of every in-range row of its list, in its snapshot."""
        return row_sectors(self.table, self.looked_up())

    def reads(self, env):
        return sorted(read.address // SECTOR for read in reads_in(env, self.region))


class Pending:
    """A running command held on a list read, and the commands that the test hands off behind it."""

    def __init__(self, env, hints):
        self.env = env
        self.hints = hints
        self.tags = tag_counter(0xA00)
        self.pools = {}
        self.tables = {}
        self.commands = []
        self.base = None
        self.running = None
        # First list position of the running command's held read
        self.first_held = None

    async def setup(self, queues, numbers):
        env = self.env
        for queue in queues:
            await env.setup_queue(queue)
        await env.write(regs.WDOG_CTRL, CTRL_LIMIT)
        for number in numbers:
            self.tables[number] = await hint_table(env, number, TABLE_ROWS)
            pool = list(range(TABLE_ROWS))
            env.rng.shuffle(pool)
            self.pools[number] = pool
        env.hbm.set_latency(*LATENCY)
        await self.hints.start()
        self.base = await read_pf_counters(env)

    def command(self, name, queue, number, count, skips, delayed=False):
        """A command of count rows of its table that no other command names, with skips out-of-range rows
        after list position 0."""
        env = self.env
        rows = [self.pools[number].pop() for _ in range(count)]
        for position in sorted(env.rng.sample(range(1, count + skips), skips)):
            rows.insert(position, env.rng.choice(OUT_OF_RANGE))
        command = Command(name, queue, number, self.tables[number], rows,
                          make_prefetch(env, number, rows, next(self.tags)))
        if delayed:
            command.delayed = command.table.row_address(rows[0]) // SECTOR
            env.hbm.delays[command.delayed] = ROW_HOLD
        self.commands.append(command)
        return command

    async def hand_off(self, command, dropped=False):
        """Ring the command alone and wait for its completion record, so the hand-off order is ours."""
        command.job = await self.hints.submit(command.queue, command.desc, dropped=dropped)
        await self.env.wait_jobs(max_cycles=HANDOFF_CYCLES)
        return command

    async def start_running(self, number):
        """Queue 0's command runs until the list read that holds RUNNING_HOLD is held."""
        env = self.env
        running = self.command("the running command", RUNNING, number, RUNNING_ROWS - 4, 4)
        held = running.desc.indices + 4 * RUNNING_HOLD
        env.ctrl_faults.append(Fault(held, held + 4, hold=True))
        await self.hand_off(running)
        await wait_until(env, lambda: env.ctrl_delayed, HANDOFF_CYCLES, "the held list read")
        self.first_held, _, _ = list_read(env, running.desc, RUNNING_HOLD)
        if not self.first_held:
            env.fail("the running command's held list read starts at position 0, so it looks up nothing")
        wanted = len(running.looked_up(self.first_held))
        await wait_until(env, lambda: len(running.reads(env)) >= wanted, PHASE_CYCLES,
                         f"the reads of the running command's first {self.first_held} list positions")
        self.running = running
        return running

    def release(self):
        if not self.env.ctrl_read.responder.release():
            self.env.fail("the running command's list read was no longer held at its release")

    async def check(self, what, done, running=None, below=None, waiting=(), dropped=()):
        """Reads and PF counters with the done commands finished, running looked up before list position
        below, and the waiting and dropped commands not started."""
        env = self.env
        await env.idle(SETTLE)
        problems = []
        rows = skipped = sectors = 0
        for command, limit in [(command, None) for command in done] + ([(running, below)] if running else []):
            wanted = sorted(row_sectors(command.table, command.looked_up(limit)))
            rows += len(command.looked_up(limit))
            skipped += len(command.skipped(limit))
            sectors += len(wanted)
            seen = command.reads(env)
            if seen != wanted:
                part = "" if limit is None else f" before list position {limit}"
                problems.append(f"{command} made {len(seen)} reads of its rows, expected each of its "
                                f"{len(wanted)} rows{part} once")
        for kind, commands in (("pending", waiting), ("dropped", dropped)):
            for command in commands:
                seen = command.reads(env)
                if seen:
                    problems.append(f"{command}, {kind}, made {len(seen)} reads of its rows")
        counts = (await read_pf_counters(env)).minus(self.base)
        rows_dropped = sum(command.desc.bags for command in dropped)
        # Every row is a sector of its own that was never read, so every lookup fetches
        expected = (rows, skipped, rows_dropped, 0, sectors, 0)
        seen = (counts.rows, counts.skipped, counts.rows_dropped, counts.present, counts.fetched, counts.dropped)
        env.dut._log.info(f"{what}: PF counts {counts}")
        if seen != expected:
            problems.append(f"PF_ROWS, PF_SKIPPED, PF_ROWS_DROPPED, PF_PRESENT, PF_FETCHED and PF_DROPPED grew by "
                            f"{seen}, expected {expected}")
        if problems:
            for problem in problems:
                env.dut._log.error(f"{what}: {problem}")
            env.fail(f"{what}: {problems[0]}")

    async def run_next(self, command, others):
        """Wait until command has read its rows, or another command has read one of its own."""
        env = self.env
        wanted = len(command.region)
        start = env.cycle
        while len(command.reads(env)) < wanted and not any(other.reads(env) for other in others):
            if env.cycle - start > PHASE_CYCLES:
                seen = ", ".join(f"{other.name} {len(other.reads(env))}" for other in [command, *others])
                env.fail(f"{command} did not read its {wanted} rows within {PHASE_CYCLES} cycles (reads: {seen})")
            await ClockCycles(env.dut.clk, 8)

    async def wait_delayed(self, command):
        """Check that the command's late read is still outstanding, then wait for its answer."""
        env = self.env
        read = next((read for read in env.hbm.log if read.address // SECTOR == command.delayed), None)
        if read is None:
            env.fail(f"{command} has not read its first row")
        if getattr(read, "answered", None) is not None:
            env.fail(f"the late read of {command} was answered before its counts were read")
        await wait_until(env, lambda: getattr(read, "answered", None) is not None, 2 * ROW_HOLD,
                         f"the late read of {command}")

    async def run_in_order(self, order, dropped=()):
        """Release the running command, then each command of order must run alone, in that order."""
        done = []
        current = self.running
        self.release()
        for position, command in enumerate(order):
            later = list(order[position + 1:])
            await self.run_next(command, later + list(dropped))
            done.append(current)
            await self.check(f"{command.name} running", done, command, None, later, dropped)
            if later:
                await self.wait_delayed(command)
            current = command
        await wait_pf_idle(self.env, PHASE_CYCLES)
        await self.check("all commands finished", done + [current], dropped=dropped)
        self.check_read_order([self.running, *order])

    def check_read_order(self, order):
        """Every hint read of a command comes after the last answer to the command before it."""
        env = self.env
        for before, after in zip(order, order[1:]):
            last = max(read.answered for read in reads_in(env, before.region))
            first = min(read.accepted for read in reads_in(env, after.region))
            env.dut._log.info(f"{after.name} read first at cycle {first}, {first - last} cycles after the last "
                              f"answer to {before.name}")
            if first <= last:
                env.fail(f"{after} read a row at cycle {first}, before the last answer to {before} at {last}")

    async def jobs_after(self, dropped=()):
        """A job of each command's queue on its rows reads none of them, and nothing cached them for a
        dropped command."""
        env = self.env
        first = len(env.hbm.log)
        jobs = []
        for command in self.commands:
            rows = env.rng.sample(command.looked_up(), min(12, len(command.looked_up())))
            bags = [rows[k:k + 4] for k in range(0, len(rows), 4)]
            await env.submit(command.queue, env.make_job(command.number, bags, next(self.tags),
                                                         dest=command.queue % 2))
            jobs.append((command, rows))
        await env.check()
        problems = []
        for command, rows in jobs:
            sectors = row_sectors(env.tables[command.number], rows)
            seen = sorted(read.address // SECTOR for read in reads_in(env, sectors, first))
            wanted = sorted(sectors) if command in dropped else []
            if seen != wanted:
                problems.append(f"the job of {command.name}'s queue made {len(seen)} reads of its {len(rows)} "
                                f"rows, expected {len(wanted)}")
        if problems:
            for problem in problems:
                env.dut._log.error(problem)
            env.fail(problems[0])


async def start(dut, seed, queues, numbers):
    env = await Env.create(dut, seed=seed, max_cycles=60_000)
    hints = Hints(env)
    pending = Pending(env, hints)
    await pending.setup(queues, numbers)
    return env, hints, pending


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_prefetch_pending_in_hand_off_order(dut):
    """Commands of four queues wait behind queue 0's running one and then run one at a time in hand-off order."""
    env, hints, pending = await start(dut, 701, (RUNNING, 2, 3, 5, 7), (1, 2))
    demand = env.new_table(64, 32, Fmt.FP32)
    await env.write_table(9, demand)
    running = await pending.start_running(1)

    # Hand-off order differs from queue order, and every command has its own count of rows and skips
    order = [
        pending.command("B", 5, 2, 24, 1, delayed=True),
        pending.command("C", 2, 1, 40, 0, delayed=True),
        pending.command("D", 7, 2, 56, 3, delayed=True),
        pending.command("E", 3, 1, 16, 2),
    ]
    for command in order:
        await pending.hand_off(command)
        dut._log.info(f"{command} handed off, completion at cycle {command.job.record_cycle}")
        if command.name == "C":
            # The queue's next entry goes ahead as if the command had completed at once
            job = await env.submit(2, env.make_job(9, [[1, 2, 3], [4]], next(pending.tags), dest=1))
            await env.wait_jobs(max_cycles=HANDOFF_CYCLES)
            dut._log.info(f"queue 2's job behind C completed at cycle {job.record_cycle}")
            if not env.ctrl_read.responder.held:
                env.fail("the running command's list read was released before queue 2's job completed")
    await ClockCycles(dut.clk, 200)
    if not await pf_busy(env):
        env.fail("STATUS.PF_BUSY reads 0 with five commands handed off")
    await pending.check("four commands pending", [], running, pending.first_held, order)

    await pending.run_in_order(order)
    for command in order:
        first_read = min(read.accepted for read in reads_in(env, command.region))
        if command.job.record_cycle >= first_read:
            env.fail(f"{command}'s completion came at cycle {command.job.record_cycle}, after its first row read")
    await pending.jobs_after()
    await env.finish()
    await hints.check()
    await check_idle_resources(env)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_prefetch_pending_replaced(dut):
    """A pending command replaced while other queues' commands wait: only it is dropped, and the
    replacement runs behind every command handed off before it."""
    env, hints, pending = await start(dut, 702, (RUNNING, 1, 4, 6), (1, 2))
    await pending.start_running(1)

    first = pending.command("P1", 6, 2, 30, 2)
    other = pending.command("Q", 1, 1, 36, 1, delayed=True)
    replacement = pending.command("P2", 6, 1, 20, 1, delayed=True)
    last = pending.command("S", 4, 2, 12, 0)
    await pending.hand_off(first, dropped=True)
    await pending.hand_off(other)
    await pending.hand_off(replacement)
    await pending.hand_off(last)
    await ClockCycles(dut.clk, 200)
    await pending.check("P1 replaced", [], pending.running, pending.first_held, [other, replacement, last], [first])

    await pending.run_in_order([other, replacement, last], [first])
    await pending.jobs_after([first])
    await env.finish()
    await hints.check()
    await check_idle_resources(env)


@cocotb.test(timeout_time=10, timeout_unit="ms")
@cocotb.parametrize(cause=["ways", "commit", "abort", "reset"])
async def test_prefetch_pending_one_dropped(dut, cause):
    """A CACHE_WAYS write, a descriptor commit, an abort or a queue reset drops the one pending command it
    names, and the others run in order."""
    seed = 710 + ["ways", "commit", "abort", "reset"].index(cause)
    env, hints, pending = await start(dut, seed, (RUNNING, 2, 5, 7), (1, 2, 3))
    await pending.start_running(1)

    ahead = pending.command("B", 5, 2, 28, 1, delayed=True)
    victim = pending.command("C", 2, 3, 44, 2)
    behind = pending.command("D", 7, 2, 20, 1)
    for command in (ahead, victim, behind):
        await pending.hand_off(command, dropped=command is victim)
    await ClockCycles(dut.clk, 100)
    await pending.check("three commands pending", [], pending.running, pending.first_held, [ahead, victim, behind])

    if cause == "ways":
        await env.set_cache_ways(2, 0x0F)
    elif cause == "commit":
        # Table 3 moves to a new region, and C keeps its snapshot of the old one
        await hint_table(env, 3, TABLE_ROWS)
    elif cause == "abort":
        await env.qwrite(2, regs.QCTRL, regs.QCTRL_ENABLE | regs.QCTRL_ABORT)
        for _ in range(200):
            if await env.qread(2, regs.QSTATUS) & regs.QSTATUS_PAUSED:
                break
            await ClockCycles(dut.clk, 8)
        else:
            env.fail("queue 2 never read PAUSED after the abort")
        await env.qwrite(2, regs.QCTRL, regs.QCTRL_ENABLE)
    else:
        await env.qwrite(2, regs.QCTRL, regs.QCTRL_ENABLE | regs.QCTRL_RESET)
        for _ in range(200):
            if not await env.qread(2, regs.QSTATUS) & regs.QSTATUS_RESETTING:
                break
            await ClockCycles(dut.clk, 8)
        else:
            env.fail("queue 2 still RESETTING 1,600 cycles after its reset")
        env.scoreboard.drop_waiting(2)
        env.queues[2].update(tail=0, consumed=0)
    await pending.check(f"after the {cause}", [], pending.running, pending.first_held, [ahead, behind], [victim])

    await pending.run_in_order([ahead, behind], [victim])
    await pending.jobs_after([victim])
    await env.finish()
    await hints.check()
    await check_idle_resources(env)
