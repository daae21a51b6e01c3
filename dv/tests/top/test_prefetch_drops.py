"""PREFETCH commands that are replaced, aborted, reset, failed or dropped by register writes, at the top."""

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from nh_model import ErrorRecord, Fmt, JobDesc, Reason, Status
from nhtb import regs
from nhtb.common import tag_counter, wait_until
from nhtb.ctrl import Fault
from nhtb.env import Env
from nhtb.hbm import DECERR
from nhtb.prefetch import (HINT_DIM, SET_SPAN, Hints, hint_table, list_read, make_prefetch, read_pf_counters, reads_in,
                           region_sectors, row_sectors, wait_pf_idle)
from nhtb.resources import check_idle_resources

NUM_MSHRS = 256
# MSHRs that hints leave to demand
RESERVE = 64
SECTOR = 64
# Latest AR handshake of a dropped command's read after the write response that dropped it. The Drops
# subsection lets lookups already in a bank allocate up to 8 cycles after they entered, and the read
# then needs its way to AR, which we allow another 8 cycles with both ports always ready.
DROP_BOUND = 16
PROBE = 7
# Control watchdog of the tests that lose a list read
CTRL_LIMIT = 8000


async def wait_record(env, job, max_cycles):
    start = env.cycle
    while job.record is None:
        if env.cycle - start > max_cycles:
            env.fail(f"{job.label}: no completion record within {max_cycles} cycles")
        await env.consume_records()
        await ClockCycles(env.dut.clk, 16)
    return job.record_cycle


def free_mshrs(env):
    value = env.dut.probe_mshr_busy.value
    if not value.is_resolvable:
        env.fail(f"probe_mshr_busy reads {value}, not a number")
    return NUM_MSHRS - int(value)


class FreeMshrWatch:
    """The most MSHRs free in any cycle while it runs."""

    def __init__(self, env):
        self.env = env
        self.most_free = 0
        # First cycle with at least RESERVE free, for the log
        self.first_free = None
        self.task = cocotb.start_soon(self._loop())

    async def _loop(self):
        while True:
            await RisingEdge(self.env.dut.clk)
            free = free_mshrs(self.env)
            self.most_free = max(self.most_free, free)
            if free >= RESERVE and self.first_free is None:
                self.first_free = self.env.cycle

    def stop(self):
        self.task.cancel()


async def commit_timed(env, number, table):
    """Commit a table descriptor; returns the cycle in which the TD_COMMIT response arrived."""
    for name, value in table.reg_words().items():
        await env.write(getattr(regs, name), value)
    await env.write(regs.TD_COMMIT, number)
    response = env.cycle
    env.tables[number] = table
    return response


def check_after(env, reads, response, what):
    """Fail if a read of a dropped command was accepted on AR later than DROP_BOUND after the response."""
    late = [read for read in reads if read.accepted > response + DROP_BOUND]
    last = max((read.accepted for read in reads), default=None)
    env.dut._log.info(f"{what}: {len(reads)} reads, the last accepted "
                      f"{'-' if last is None else last - response} cycles after the write response")
    if late:
        env.fail(f"{what}: {len(late)} reads accepted more than {DROP_BOUND} cycles after the write response, "
                 f"first at +{late[0].accepted - response} (sector {late[0].address // SECTOR:#x})")


# Replacement under MSHR pressure

HELD_LATENCY = 5000
BAG_ROWS = 40
# J1 and J2 hit, so once queue 0's job has completed they need only their dispatch and records
P1_BOUND = 2000


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_prefetch_replaced_under_mshr_pressure(dut):
    """P1: PREFETCH Pa, job J1, PREFETCH Pb, job J2 on queue 3 while queue 0 leaves fewer than 64 MSHRs free."""
    env = await Env.create(dut, seed=611, max_cycles=200_000)
    for queue in (0, 3):
        await env.setup_queue(queue)
    await env.write(regs.WDOG_RD0, 4 * HELD_LATENCY)
    await env.write(regs.WDOG_RD1, 4 * HELD_LATENCY)
    stream = env.new_table(2 * BAG_ROWS, 64, Fmt.FP32, stride=256, base=env.alloc(2 * BAG_ROWS * 256, SECTOR))
    await env.write_table(0, stream)
    await hint_table(env, 1, 1024)
    await hint_table(env, 2, 64)
    hints = Hints(env)
    await hints.start()
    tags = tag_counter(0x300)

    # J1 and J2 will hit, so they need no MSHR
    env.hbm.set_latency(20, 60)
    j1_bags = [[1, 2, 3, 4], [5, 6]]
    j2_bags = [[7, 8], [9, 10, 11]]
    await env.submit(3, env.make_job(2, j1_bags + j2_bags, next(tags)))
    await env.check()

    # Queue 0's all-miss FP32 job of two bags of 40 has its reads held 5,000 cycles, 320 sectors on 256 MSHRs
    env.hbm.set_fixed_latency(HELD_LATENCY)
    order = list(range(2 * BAG_ROWS))
    env.rng.shuffle(order)
    first = len(env.hbm.log)
    held = await env.submit(0, env.make_job(0, [order[:BAG_ROWS], order[BAG_ROWS:]], next(tags)))
    await wait_until(env, lambda: free_mshrs(env) < RESERVE, 2000, "fewer than 64 free MSHRs")
    first_due = min(read.due for read in env.hbm.log[first:])

    watch = FreeMshrWatch(env)
    doorbell = env.cycle
    pa_rows = env.rng.sample(range(1024), 300)
    pb_rows = env.rng.sample(range(1024), 200)
    await hints.submit(3, make_prefetch(env, 1, pa_rows, next(tags)), may_drop=True)
    j1 = await env.submit(3, env.make_job(2, j1_bags, next(tags)))
    await hints.submit(3, make_prefetch(env, 1, pb_rows, next(tags)))
    j2 = await env.submit(3, env.make_job(2, j2_bags, next(tags)))

    # Both jobs complete at most P1_BOUND cycles after queue 0's job
    while env.cycle < first_due - 10:
        await ClockCycles(dut.clk, 16)
    watch.stop()
    done = await wait_record(env, held, 4 * HELD_LATENCY)
    await wait_record(env, j1, P1_BOUND)
    await wait_record(env, j2, P1_BOUND)
    dut._log.info(f"queue 3's records {[job.record_cycle - doorbell for job in env.scoreboard.jobs[3][1:]]} and "
                  f"queue 0's {done - doorbell} cycles after queue 3's doorbell; at most {watch.most_free} MSHRs "
                  f"free until queue 0's reads were due")
    if watch.most_free >= RESERVE:
        env.fail(f"{watch.most_free} MSHRs were free at one time, first {watch.first_free - doorbell} cycles "
                 f"after the doorbell, so hints could run and the case is not P1")
    for job in (j1, j2):
        if job.record_cycle > done + P1_BOUND:
            env.fail(f"{job.label} completed {job.record_cycle - done} cycles after queue 0's job")

    await env.finish()
    seen = await hints.check()
    expected = (len(pb_rows), 0, len(pa_rows), len(pb_rows))
    if (seen.rows, seen.skipped, seen.rows_dropped, seen.sectors) != expected:
        env.fail(f"PF counts {seen}: expected rows, skipped, rows dropped and sectors {expected} "
                 f"(Pa wholly dropped, Pb wholly looked up)")
    await check_idle_resources(env)


# Abort and queue reset with hint and list reads outstanding

@cocotb.test(timeout_time=120, timeout_unit="ms")
@cocotb.parametrize(action=["abort", "reset"])
async def test_prefetch_abort_reset_reads_outstanding(dut, action):
    """P2: queue 2's running command is aborted or reset with a failing list read and hint reads outstanding."""
    env = await Env.create(dut, seed=621 if action == "abort" else 622, max_cycles=200_000)
    for queue in (2, 6):
        await env.setup_queue(queue)
    await env.write(regs.WDOG_RD0, 3000)
    await env.write(regs.WDOG_RD1, 3000)
    if action == "reset":
        await env.write(regs.WDOG_CTRL, CTRL_LIMIT)
    first = await hint_table(env, 1, 4096)
    second = await hint_table(env, 2, 512)
    hints = Hints(env)
    await hints.start()
    tags = tag_counter(0x400)
    env.hbm.set_latency(150, 250)

    # Queue 2's command: a DECERR and a lost hint read at list positions 2040 and 2041, and a failing list
    # read from position 2600, late enough that all three are outstanding together whether the list is read
    # ahead or as the rows go out
    rows = env.rng.sample(range(4096), 4000)
    running = make_prefetch(env, 1, rows, next(tags))
    decerr_sector = first.row_address(rows[2040]) // SECTOR
    lost_sector = first.row_address(rows[2041]) // SECTOR
    env.hbm.errors[decerr_sector] = DECERR
    env.hbm.delays[decerr_sector] = 1500
    env.hbm.drops[lost_sector] = 1
    fault_at = running.indices + 4 * 2600
    if action == "abort":
        env.ctrl_faults.append(Fault(fault_at, fault_at + 4, response="decerr", hold=True))
    else:
        env.ctrl_faults.append(Fault(fault_at, fault_at + 4, drop=True))
    await hints.submit(2, running, may_drop=True)
    await wait_until(env, lambda: env.ctrl_delayed or env.ctrl_dropped, 6000, "the list read to fail")
    list_issued = env.cycle
    await wait_until(env, lambda: reads_in(env, {decerr_sector}) and reads_in(env, {lost_sector}), 6000,
                     "the hint reads to fail")

    # Queue 6's command is pending behind it: 90 rows in range, too few to meet the MSHR reserve, and 10
    # skipped
    pending_rows = env.rng.sample(range(512), 90)
    for position in sorted(env.rng.sample(range(100), 10)):
        pending_rows.insert(position, env.rng.choice([512, 4000, -1]))
    pending = make_prefetch(env, 2, pending_rows, next(tags))
    pending_job = await hints.submit(6, pending)
    await wait_record(env, pending_job, 2000)

    position, _, _ = list_read(env, running, 2600)
    if position <= 2041:
        env.fail(f"the failing list read starts at position {position}, so it holds the failing hint rows")
    # Every failing read must still be outstanding at the abort or reset
    decerr_read = reads_in(env, {decerr_sector})[0]
    lost_read = reads_in(env, {lost_sector})[0]
    if env.cycle >= min(decerr_read.due, lost_read.accepted + 3000):
        env.fail(f"a failing hint read ended before the {action} at cycle {env.cycle}")
    if action == "reset" and env.cycle >= list_issued + CTRL_LIMIT:
        env.fail(f"the lost list read timed out before the reset at cycle {env.cycle}")
    if action == "abort":
        await env.qwrite(2, regs.QCTRL, regs.QCTRL_ENABLE | regs.QCTRL_ABORT)
        await ClockCycles(dut.clk, 20)
        env.ctrl_read.responder.release()
        for _ in range(500):
            if await env.qread(2, regs.QSTATUS) & regs.QSTATUS_PAUSED:
                break
            await ClockCycles(dut.clk, 8)
        else:
            env.fail("queue 2 never read PAUSED after the abort")
        await env.qwrite(2, regs.QCTRL, regs.QCTRL_ENABLE)
        list_reason = Reason.CSR_READ
    else:
        await env.qwrite(2, regs.QCTRL, regs.QCTRL_ENABLE | regs.QCTRL_RESET)
        for _ in range(500):
            if not await env.qread(2, regs.QSTATUS) & regs.QSTATUS_RESETTING:
                break
            await ClockCycles(dut.clk, 8)
        else:
            env.fail("queue 2 still RESETTING 4,000 cycles after its reset")
        env.scoreboard.drop_waiting(2)
        env.queues[2].update(tail=0, consumed=0)
        list_reason = Reason.CSR_TIMEOUT
    dut._log.info(f"{action} of queue 2 at cycle {env.cycle}; list read from position {position} fails")

    # Every record of queue 2's command names it, also those that end after the reset
    tag = running.tag
    env.expected_errors += [
        ErrorRecord(Reason.ROW_DECERR, 2, tag, 0, 1, decerr_sector * SECTOR),
        ErrorRecord(Reason.ROW_TIMEOUT, 2, tag, 0, 1, lost_sector * SECTOR),
        ErrorRecord(list_reason, 2, tag, 0, 1, position),
    ]
    await wait_pf_idle(env, 20_000)
    in_range = [row for row in pending_rows if 0 <= row < 512]
    fetched = sorted(read.address // SECTOR for read in reads_in(env, row_sectors(second, in_range)))
    hint_reads = len(reads_in(env, region_sectors(first) | region_sectors(second)))

    # The queue works again, and queue 6's command ran whole after queue 2's
    await env.submit(2, env.make_job(2, [[1, 2], [3]], next(tags)))
    await env.finish()
    seen = await hints.check()
    problems = []
    if seen.skipped != 10:
        problems.append(f"PF_SKIPPED grew by {seen.skipped}, queue 6's command skips 10 rows")
    if fetched != sorted(row_sectors(second, in_range)):
        problems.append(f"queue 6's command read {len(fetched)} sectors, not each of its {len(in_range)} rows once")
    if seen.rows_dropped < len(rows) - position:
        problems.append(f"PF_ROWS_DROPPED grew by {seen.rows_dropped}, but list positions {position} on were "
                        f"never sent")
    if seen.rows != seen.sectors:
        problems.append(f"{seen.rows} one-sector rows looked up gave {seen.sectors} sector outcomes")
    # Queue 6's rows were each read, so the bank drops are all queue 2's
    looked_up = seen.rows - len(in_range)
    running_reads = hint_reads - len(in_range)
    if looked_up != running_reads + seen.dropped:
        problems.append(f"queue 2's command looked up {looked_up} rows, made {running_reads} reads and had "
                        f"{seen.dropped} dropped at the bank")
    if seen.rows_dropped != len(rows) - looked_up:
        problems.append(f"PF_ROWS_DROPPED grew by {seen.rows_dropped}, queue 2's command left "
                        f"{len(rows) - looked_up} rows")
    if seen.fetched != hint_reads:
        problems.append(f"PF_FETCHED grew by {seen.fetched}, and {hint_reads} hint reads were made")
    if problems:
        env.fail("; ".join(problems))
    await check_idle_resources(env)


# Failed list reads

@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_prefetch_list_read_errors(dut):
    """P3: SLVERR, DECERR and a timeout on a list read mid-command, each followed by a job and a PREFETCH."""
    env = await Env.create(dut, seed=631, max_cycles=200_000)
    await env.setup_queue(1)
    await env.write_table(0, env.new_table(32, 8, Fmt.FP32))
    await hint_table(env, 1, 2048)
    hints = Hints(env)
    tags = tag_counter(0x500)
    env.hbm.set_latency(40, 120)

    for kind in ("slverr", "decerr", "timeout"):
        await hints.start()
        rows = env.rng.sample(range(2048), 1200)
        command = make_prefetch(env, 1, rows, next(tags))
        fault_at = command.indices + 4 * 600
        if kind == "timeout":
            await env.write(regs.WDOG_CTRL, 1000)
            env.ctrl_faults.append(Fault(fault_at, fault_at + 4, drop=True))
        else:
            env.ctrl_faults.append(Fault(fault_at, fault_at + 4, response=kind, hold=True))
        await hints.submit(1, command, may_drop=True)
        job = await env.submit(1, env.make_job(0, [[1, 2, 3], [4], [5, 6]], next(tags)))

        # The list read fails after the job behind the command has completed
        await wait_record(env, job, 5000)
        await wait_until(env, lambda: env.ctrl_delayed or env.ctrl_dropped, 5000, "the list read to fail")
        position, _, _ = list_read(env, command, 600)
        if kind == "timeout":
            await ClockCycles(dut.clk, 1200)
        else:
            env.ctrl_read.responder.release()
            await ClockCycles(dut.clk, 50)
        env.ctrl_delayed.clear()
        env.ctrl_dropped.clear()
        later = env.rng.sample(range(2048), 50)
        await hints.submit(1, make_prefetch(env, 1, later, next(tags)))
        reason = Reason.CSR_TIMEOUT if kind == "timeout" else Reason.CSR_READ
        env.expected_errors.append(ErrorRecord(reason, 1, command.tag, 0, 1, position))
        await env.check()
        seen = await hints.check()

        # Rows of the reads before the failed one are looked up, the rest dropped
        expected = (position + len(later), 0, len(rows) - position)
        dut._log.info(f"{kind}: list read from position {position} failed; PF counts {seen}")
        if (seen.rows, seen.skipped, seen.rows_dropped) != expected:
            env.fail(f"{kind}: PF_ROWS, PF_SKIPPED and PF_ROWS_DROPPED grew by "
                     f"{(seen.rows, seen.skipped, seen.rows_dropped)}, expected {expected}")
    await env.finish()
    await check_idle_resources(env)


# Drops by register writes

async def probe_reads(env, number, rows, tag):
    """Look rows up from the probe queue, which allocates nothing; returns the sectors read from memory."""
    first = len(env.hbm.log)
    await env.submit(PROBE, env.make_job(number, [[row] for row in rows], tag, dest=1))
    await env.check()
    return sorted(read.address // SECTOR for read in env.hbm.log[first:])


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_prefetch_cache_ways_write(dut):
    """P5: a CACHE_WAYS write drops the queue's pending command whole and its running one from then on."""
    env = await Env.create(dut, seed=651, max_cycles=200_000)
    for queue in (3, 4, 5, PROBE):
        await env.setup_queue(queue)
    await env.set_cache_ways(PROBE, 0)
    await env.set_cache_ways(3, 0xF0)
    # Row r lies in set r mod 512
    table = await hint_table(env, 2, 24 * 512)
    await env.count_lookups()
    hints = Hints(env)
    await hints.start()
    tags = tag_counter(0x600)
    env.hbm.set_latency(150, 250)
    target_set = 100
    in_set = [target_set + 512 * k for k in range(24)]
    fillers = [row for row in range(24 * 512) if row % 512 != target_set]
    env.rng.shuffle(fillers)

    # Queue 3 keeps four lines of the set in ways 4 to 7
    hot = in_set[:4]
    await env.submit(3, env.make_job(2, [hot], next(tags), dest=1))
    await env.check()

    # Queue 5's command runs while queue 4's waits, then queue 4's mask changes
    ahead = make_prefetch(env, 2, fillers[:1500], next(tags))
    await hints.submit(5, ahead)
    await wait_until(env, lambda: len(reads_in(env, row_sectors(table, fillers[:1500]))) >= 100, 3000,
                     "queue 5's hint reads")
    waiting_rows = fillers[1500:2100]
    waiting = await hints.submit(4, make_prefetch(env, 2, waiting_rows, next(tags)), may_drop=True)
    await wait_record(env, waiting, 2000)
    if not await env.read(regs.STATUS) & regs.STATUS_PF_BUSY:
        env.fail("PF_BUSY reads 0 with two commands handed off")
    await env.set_cache_ways(4, 0xF0)
    if len(reads_in(env, row_sectors(table, fillers[:1500]))) > 1400:
        env.fail("queue 5's command was nearly done at the write, so queue 4's may have started")
    await wait_pf_idle(env, 20_000)
    before = await read_pf_counters(env)

    # A command under 0xF0 runs, and queue 4's mask becomes 0x0F while its rows stream
    head = fillers[2100:4100]
    running_rows = head + in_set[4:12]
    await hints.submit(4, make_prefetch(env, 2, running_rows, next(tags)), may_drop=True)
    head_sectors = row_sectors(table, head)
    await wait_until(env, lambda: len(reads_in(env, head_sectors)) >= 300, 8000, "queue 4's hint reads")
    await env.set_cache_ways(4, 0x0F)
    response = env.cycle
    sent = len(reads_in(env, head_sectors))
    if sent > len(head) - 200:
        env.fail(f"queue 4's command had {sent} of its {len(head)} head rows read at the write")
    await wait_pf_idle(env, 20_000)
    check_after(env, reads_in(env, head_sectors | row_sectors(table, in_set[4:12])), response,
                "queue 4's command under 0xF0")
    if reads_in(env, row_sectors(table, waiting_rows)):
        env.fail("queue 4's pending command, dropped by the first write, read its rows")
    missing = await probe_reads(env, 2, hot, next(tags))
    if missing:
        env.fail(f"queue 3's lines in ways 4 to 7 were evicted: sectors {[hex(s) for s in missing]} missed")

    # A command of eight rows of the set under 0x0F allocates only in ways 0 to 3, so queue 3's lines stay
    fresh = in_set[12:20]
    first = len(env.hbm.log)
    fresh_before = await read_pf_counters(env)
    fresh_job = await hints.submit(4, make_prefetch(env, 2, fresh, next(tags)), may_drop=True)
    await wait_record(env, fresh_job, 2000)
    await wait_pf_idle(env, 5000)
    fresh_counts = (await read_pf_counters(env)).minus(fresh_before)
    fresh_reads = len(reads_in(env, row_sectors(table, fresh), first))
    missing = await probe_reads(env, 2, hot, next(tags))
    dut._log.info(f"queue 4's command under 0x0F read {fresh_reads} of its 8 rows of set {target_set}, PF counts "
                  f"{fresh_counts}")
    if not fresh_reads:
        env.fail("queue 4's command under 0x0F read none of its rows")
    if missing:
        env.fail(f"after a command of queue 4 under 0x0F, sectors {[hex(s) for s in missing]} of queue 3's lines "
                 f"in ways 4 to 7 missed")
    await env.finish()
    seen = await hints.check()
    after = (await read_pf_counters(env)).minus(before)
    dut._log.info(f"PF counts over the whole test {seen}, after the first write {after}")
    if seen.rows_dropped - after.rows_dropped != len(waiting_rows):
        env.fail(f"the first write dropped {seen.rows_dropped - after.rows_dropped} rows, the pending command had "
                 f"{len(waiting_rows)}")
    # Rows of distinct sectors never read before are each fetched or dropped at the bank
    looked_up = after.rows - len(fresh)
    running_reads = len(reads_in(env, head_sectors))
    if not running_reads <= looked_up <= running_reads + after.dropped:
        env.fail(f"queue 4's running command looked up {looked_up} rows and read {running_reads}, with "
                 f"{after.dropped} hint sectors dropped")
    if after.rows_dropped != len(running_rows) - looked_up or looked_up > len(head):
        env.fail(f"the second write dropped {after.rows_dropped} rows, expected the {len(running_rows) - looked_up} "
                 f"the running command did not look up, its {len(running_rows) - len(head)} rows of set "
                 f"{target_set} among them")
    if seen.rows != seen.sectors:
        env.fail(f"{seen.rows} one-sector rows looked up gave {seen.sectors} sector outcomes")
    await check_idle_resources(env)


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_prefetch_descriptor_commit(dut):
    """P5: a TD_COMMIT drops the running and the pending command on its table, and no other."""
    env = await Env.create(dut, seed=652, max_cycles=200_000)
    for queue in (0, 4, 5, 6):
        await env.setup_queue(queue)
    old = await hint_table(env, 1, 4096)
    other = await hint_table(env, 2, 512)
    hints = Hints(env)
    await hints.start()
    tags = tag_counter(0x700)
    env.hbm.set_latency(150, 250)

    running_rows = env.rng.sample(range(4096), 3000)
    pending_rows = env.rng.sample(range(4096), 500)
    # Few enough rows that queue 6's command never meets the MSHR reserve
    other_rows = env.rng.sample(range(512), 100)
    await hints.submit(4, make_prefetch(env, 1, running_rows, next(tags)), may_drop=True)
    await wait_until(env, lambda: len(reads_in(env, region_sectors(old))) >= 300, 6000, "queue 4's hint reads")
    pending = await hints.submit(5, make_prefetch(env, 1, pending_rows, next(tags)), may_drop=True)
    unrelated = await hints.submit(6, make_prefetch(env, 2, other_rows, next(tags)))
    await wait_record(env, pending, 2000)
    await wait_record(env, unrelated, 2000)

    # Table 1 moves to a new region with new rows
    new = env.new_table(4096, HINT_DIM, Fmt.FP32, stride=SECTOR, base=env.alloc(4096 * SECTOR, SET_SPAN))
    pending_sectors = row_sectors(old, pending_rows) - row_sectors(old, running_rows)
    response = await commit_timed(env, 1, new)
    sent = len(reads_in(env, region_sectors(old)))
    if sent > len(running_rows) - 200:
        env.fail(f"queue 4's command had {sent} of its {len(running_rows)} rows read at the commit")
    await wait_pf_idle(env, 20_000)
    check_after(env, reads_in(env, region_sectors(old)), response, "commands on the old table 1")
    if reads_in(env, pending_sectors):
        env.fail("queue 5's pending command on table 1 read rows that only it names, after the commit dropped it")
    fetched = reads_in(env, row_sectors(other, other_rows))
    if len(fetched) != len(other_rows):
        env.fail(f"queue 6's command on table 2 read {len(fetched)} sectors, not its {len(other_rows)} rows")

    # Jobs and commands on table 1 now read the new region
    first = len(env.hbm.log)
    await env.submit(0, env.make_job(1, [[5, 6, 7], [8]], next(tags)))
    await hints.submit(4, make_prefetch(env, 1, [100, 200, 300], next(tags)))
    await env.finish()
    if reads_in(env, region_sectors(old), first):
        env.fail("table 1 was read in its old region after its commit")
    seen = await hints.check()
    dut._log.info(f"PF counts {seen}; {sent} rows of queue 4's command read at the commit")
    # Rows of distinct sectors never read before are each fetched or dropped at the bank
    looked_up = seen.rows - len(other_rows) - 3
    old_reads = len(reads_in(env, region_sectors(old)))
    if not old_reads <= looked_up <= old_reads + seen.dropped:
        env.fail(f"queue 4's command looked up {looked_up} rows and read {old_reads}, with {seen.dropped} hint "
                 f"sectors dropped")
    if seen.rows_dropped != len(pending_rows) + len(running_rows) - looked_up:
        env.fail(f"PF_ROWS_DROPPED grew by {seen.rows_dropped}, expected the pending command's "
                 f"{len(pending_rows)} rows and the {len(running_rows) - looked_up} the running one did not look up")
    if seen.rows != seen.sectors:
        env.fail(f"{seen.rows} one-sector rows looked up gave {seen.sectors} sector outcomes")
    await check_idle_resources(env)


# Abort and reset under traffic

@cocotb.test(timeout_time=120, timeout_unit="ms")
@cocotb.parametrize(action=["abort", "reset"])
async def test_prefetch_abort_reset_resources(dut, action):
    """Abort or reset of a queue with a job issuing rows and a command fetching: every resource free after."""
    env = await Env.create(dut, seed=661 if action == "abort" else 662, max_cycles=200_000)
    for queue in (2, 5):
        await env.setup_queue(queue)
    await env.write_table(0, env.new_table(256, 32, Fmt.FP32))
    await hint_table(env, 1, 4096)
    hints = Hints(env)
    await hints.start()
    tags = tag_counter(0x800)
    env.hbm.set_latency(300, 500)

    await hints.submit(2, make_prefetch(env, 1, env.rng.sample(range(4096), 3000), next(tags)), may_drop=True)
    aborted = (Status.ABORTED, Reason.ABORTED)
    for _ in range(2):
        bags = [[env.rng.randrange(256) for _ in range(8)] for _ in range(30)]
        await env.submit(2, env.make_job(0, bags, next(tags), dest=1), early=aborted)
    other = await env.submit(5, env.make_job(0, [[env.rng.randrange(256) for _ in range(6)] for _ in range(20)],
                                             next(tags)))
    await wait_until(env, lambda: env.hbm.outstanding() > 150, 5000, "150 row reads outstanding")

    if action == "abort":
        await env.qwrite(2, regs.QCTRL, regs.QCTRL_ENABLE | regs.QCTRL_ABORT)
        for _ in range(2000):
            if await env.qread(2, regs.QSTATUS) & regs.QSTATUS_PAUSED:
                break
            await ClockCycles(dut.clk, 8)
        else:
            env.fail("queue 2 never read PAUSED after the abort")
        await env.qwrite(2, regs.QCTRL, regs.QCTRL_ENABLE)
    else:
        await env.qwrite(2, regs.QCTRL, regs.QCTRL_ENABLE | regs.QCTRL_RESET)
        for _ in range(2000):
            if not await env.qread(2, regs.QSTATUS) & regs.QSTATUS_RESETTING:
                break
            await ClockCycles(dut.clk, 8)
        else:
            env.fail("queue 2 still RESETTING 16,000 cycles after its reset")
        env.scoreboard.drop_waiting(2)
        env.queues[2].update(tail=0, consumed=0)
    await env.submit(2, env.make_job(0, [[1, 2], [3]], next(tags)))
    await env.finish()
    await hints.check()
    if other.record.status != Status.OK:
        env.fail(f"queue 5's job was disturbed by the {action} of queue 2")
    await check_idle_resources(env)


# Invalidates with hint fills outstanding

@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_prefetch_invalidate_fills_outstanding(dut):
    """Invalidate range and invalidate all while hint fills of changed rows are outstanding."""
    env = await Env.create(dut, seed=671, max_cycles=200_000)
    for queue in (0, 1):
        await env.setup_queue(queue)
    table = await hint_table(env, 1, 256)
    hints = Hints(env)
    await hints.start()
    tags = tag_counter(0x900)

    for opcode in (2, 3):
        rows = list(range(64)) if opcode == 2 else list(range(128, 192))
        env.hbm.set_fixed_latency(2000)
        first = len(env.hbm.log)
        await hints.submit(1, make_prefetch(env, 1, rows, next(tags)))
        sectors = row_sectors(table, rows)
        await wait_until(env, lambda: len(reads_in(env, sectors, first)) == len(rows), 2000,
                         "every hint read accepted")

        # The host rewrites the rows while their old data is on the way, then invalidates
        env.hbm.set_latency(20, 60)
        for row in rows:
            env.mem.write(table.row_address(row), env.random_row(Fmt.FP32, HINT_DIM))
        env.model.forget_rows()
        if opcode == 2:
            invalidate = JobDesc(opcode=2, tag=next(tags), inv_start=table.row_address(rows[0]),
                                 inv_end=table.row_address(rows[-1]) + SECTOR)
        else:
            invalidate = JobDesc(opcode=3, tag=next(tags))
        await env.submit(0, invalidate)
        bags = [rows[k:k + 8] for k in range(0, len(rows), 8)]
        early = await env.submit(0, env.make_job(1, bags, next(tags), dest=1))
        await wait_record(env, early, 1900)
        if env.hbm.outstanding() == 0:
            env.fail("the hint fills had landed before the job behind the invalidate completed")
        await env.check()

        # Once the old fills have landed the rows must still read as rewritten
        await wait_until(env, lambda: env.hbm.outstanding() == 0, 3000, "the old hint fills to land")
        await env.submit(0, env.make_job(1, list(reversed(bags)), next(tags), dest=1))
        await env.check()
    await env.finish()
    await hints.check()
    await check_idle_resources(env)
