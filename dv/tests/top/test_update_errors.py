"""UPDATE jobs that meet errors: gradient row edges, failed row writes and reads, and ECC errors."""

import cocotb

from nh_model import ErrorRecord, JobDesc, Ram, Reason, Status
from nhtb import regs
from nhtb.common import tag_counter, wait_until
from nhtb.ctrl import Fault
from nhtb.env import Env
from nhtb.prefetch import make_prefetch
from nhtb.resources import check_idle_resources
from nhtb.update import Trainer
from nhtb.update_faults import (SECTOR, clear_sector_faults, fail_sector, first_pass_rejection, install, reads_of,
                                rejected, submit_early)

# Limits of the tests with retired transactions, and how late their responses come
WATCHDOG = 1000
LATE = 2500


async def start(dut, seed, queues=(0,), max_cycles=200_000):
    env = await Env.create(dut, seed=seed, max_cycles=max_cycles)
    for queue in queues:
        await env.setup_queue(queue)
    await env.count_lookups()
    return env, Trainer(env)


def sorted_rows(env, table, count):
    return sorted(env.rng.sample(range(table.last_row + 1), count))


# Contributions at the edge of the gradient rows

@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_update_grad_rows_zero_and_one(dut):
    """B = 0 and B = 1 under both SKIP settings, int32 and int64, with contributions at B - 1, B and negative
    values: out of range ones skipped with their records or poisoning the entry, the others pooled."""
    env, trainer = await start(dut, 401)
    table = await trainer.table(2, 48, 8)
    address, stride = trainer.gradients(1, 8)
    tags = tag_counter(0x4100)
    for grad_rows in (0, 1):
        for skip in (1, 0):
            for idx64 in (0, 1):
                negative = [-(1 << 40), -(1 << 63)] if idx64 else [-(1 << 31), -2]
                edge = [grad_rows - 1, grad_rows]
                lists = [[grad_rows - 1], [grad_rows], [negative[0]], edge + [negative[1]], [],
                         [grad_rows - 1, grad_rows - 1], [grad_rows, grad_rows - 1]]
                rows = sorted_rows(env, table, len(lists))
                weights = True if (skip, idx64) == (1, 1) else None
                job = await trainer.submit(0, trainer.make_update(2, rows, lists, (address, stride, grad_rows),
                                                                  next(tags), skip=skip, idx64=idx64,
                                                                  weights=weights))
                completion = job.results[0].completion
                dut._log.info(f"B = {grad_rows}, SKIP {skip}, int{64 if idx64 else 32}: status "
                              f"{Status(completion.status).name}, {completion.bags_poisoned} rows not written, "
                              f"{completion.skipped} skipped")
                # Each UPDATE writes up to 12 records, so the log is read after each
                await env.check()
    await env.finish()
    trainer.check_tables()


# Failed row writes mark the table bad

async def bad_table_case(env, trainer, tags, number, kind):
    """An UPDATE whose row write of entry 2 fails; an UPDATE, a job and a PREFETCH of the table behind it in
    its own queue and in queue 1 are rejected with TABLE_BAD, and run once the table is committed again.

    Queue 1's entries are rung once an UPDATE of queue 0 has written a row, so that queue 1's UPDATE is
    dispatched after that one's record and the order of the two is fixed.
    """
    dut = env.dut
    table = await trainer.table(number, 16, 8, stride=64)
    grad = trainer.gradients(4, 8)
    start = table.row_address(6)
    if kind == "timeout":
        fault = Fault(start, start + 36, hold=True)
        reason = Reason.OUT_TIMEOUT
    else:
        fault = Fault(start, start + 36, response=kind)
        reason = Reason.OUT_WRITE
    env.out_write.faults.append(fault)
    faulted = len(env.out_write.faulted)
    first = await trainer.submit(0, trainer.make_update(number, [1, 4, 6, 9, 12], [[0], [1], [2, 3], [3], [0, 2]],
                                                        (*grad, 4), next(tags)), write_failures={2: reason})
    if not first.results[0].marks_table_bad:
        env.fail("the model does not mark the table bad")

    async def behind(queue, rows, ring):
        update = await trainer.submit(queue, trainer.make_update(number, rows, [[1], [2]], (*grad, 4), next(tags)),
                                      ring=ring)
        await env.submit(queue, env.make_job(number, [[1, 2], [6]], next(tags)), ring=ring)
        await env.submit(queue, make_prefetch(env, number, [6, 9], next(tags)), ring=ring)
        return update

    async def ring_second_queue(writer):
        await wait_until(env, lambda: writer.writes, 20_000, "a row write of queue 0's UPDATE", poll=4)
        await env.qwrite(1, regs.RING_TAIL, env.queues[1]["tail"] & 0xFFFF)

    await behind(0, [3, 7], True)
    await behind(1, [5, 8], False)
    await ring_second_queue(first)
    if kind == "timeout":
        await wait_until(env, lambda: len(env.out_write.faulted) > faulted, 20_000, "the held row write", poll=4)
        env.scoreboard.retired_writes.add(env.out_write.faulted[-1][0])
    await env.wait_jobs()
    if kind == "timeout":
        # The retired write's response comes after the record
        if env.out_write.responder.release() != 1:
            env.fail("the held row write response was not waiting")
        await env.idle(100)
        low, high = env.expected_late
        env.expected_late = (low + 1, high + 1)
    await env.check()

    low_bits, high_bits = await env.read(regs.TD_BAD_LO), await env.read(regs.TD_BAD_HI)
    want = 1 << number
    dut._log.info(f"{kind}: record {Reason(first.record.reason).name} entry {first.record.bag} ROW_BAG "
                  f"{first.record.row_bag}, TD_BAD_LO {low_bits:#x}, TD_BAD_HI {high_bits:#x}")
    if (low_bits | high_bits << 32) != want:
        env.fail(f"TD_BAD_HI:TD_BAD_LO reads {high_bits:#x}:{low_bits:#x} after the failed row write of table "
                 f"{number}, expected {want >> 32:#x}:{want & 0xFFFF_FFFF:#x}")
    statuses = [job.record.status for queue in (0, 1) for job in env.scoreboard.jobs[queue][-3:]]
    if statuses != [Status.REJECTED] * 6:
        env.fail(f"the six entries behind the failed UPDATE completed {statuses}, not all REJECTED")

    # A commit clears the mark, and the same entries run
    await env.write_table(number, table)
    if await env.read(regs.TD_BAD_LO) or await env.read(regs.TD_BAD_HI):
        env.fail(f"TD_BAD still set after table {number} was committed again")
    update = await behind(0, [3, 7], True)
    await behind(1, [5, 8], False)
    await ring_second_queue(update)
    await env.check()
    statuses = [job.record.status for queue in (0, 1) for job in env.scoreboard.jobs[queue][-3:]]
    if statuses != [Status.OK] * 6:
        env.fail(f"the six entries after the commit completed {statuses}, not all OK")


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_update_failed_writes_table_bad(dut):
    """SLVERR, DECERR and a retired row write with its late response: ERROR with the write's reason and ROW_BAG,
    TD_BAD_LO or TD_BAD_HI set, an UPDATE, a job and a PREFETCH of the table queued behind it in its own
    queue and in another one rejected with TABLE_BAD, and all of them correct after a commit."""
    env, trainer = await start(dut, 402, queues=(0, 1), max_cycles=150_000)
    await env.write(regs.WDOG_OUT, WATCHDOG)
    tags = tag_counter(0x4200)
    for number, kind in ((13, "slverr"), (40, "decerr"), (63, "timeout")):
        await bad_table_case(env, trainer, tags, number, kind)
    await env.finish()
    trainer.check_tables()
    await check_idle_resources(env)


# Failed row reads of G(u) and W(u)

ROW_CASES = [(reason, place, merged) for reason in (Reason.ROW_SLVERR, Reason.ROW_DECERR, Reason.ROW_TIMEOUT)
             for place in ("grad", "row") for merged in (False, True)]


async def row_read_case(env, trainer, tags, table, grad, reason, place, merged):
    """Entry 2 of 6 meets a failed read: of a gradient row (place "grad") or its trained row ("row").

    Merged, entry 3 reads the same gradient row, or a forward job of queue 1 reads the trained row first, from
    a slow memory, and the UPDATE is rung once that read is out, so that W(2) finds the line filling. The
    entry writes no row, with its record, and the entries after it run.
    """
    dut = env.dut
    address, stride, grad_rows = grad
    bad = env.rng.randrange(grad_rows)
    others = [c for c in range(grad_rows) if c != bad]
    lists = [[env.rng.choice(others)] for _ in range(6)]
    lists[2] = [others[0], bad]
    if merged and place == "grad":
        lists[3] = [bad, others[1]]
    rows = sorted_rows(env, table, 6)
    if place == "grad":
        sector = (address + bad * stride) // SECTOR
    else:
        sector = table.row_address(rows[2]) // SECTOR
    mark = len(env.hbm.log)
    fail_sector(env, sector, reason, LATE)
    desc = trainer.make_update(7, rows, lists, grad, next(tags))
    forward = None
    if merged and place == "row":
        # The line stays filling until W(2) comes; an error response still comes before the limit
        env.hbm.delays[sector] = LATE if reason == Reason.ROW_TIMEOUT else WATCHDOG - 200
        forward = await env.submit(1, env.make_job(7, [[rows[2]]], next(tags)))
        await wait_until(env, lambda: reads_of(env, sector, mark), 20_000, "the forward job's read", poll=1)
        # W(2) may also read the sector on its own, which only a retired read tells apart
        with_merge = env.model.run(desc, 0, table)
        faults = dict(env.model.row_faults)
        env.model.row_faults.clear()
        alone = env.model.run(desc, 0, table)
        env.model.row_faults.update(faults)
        update = await env.submit(0, desc, results=[with_merge])
    else:
        update = await trainer.submit(0, desc)
    await env.wait_jobs()
    reads = len(reads_of(env, sector, mark))
    if forward is not None:
        if reads > 1 and reason == Reason.ROW_TIMEOUT:
            update.results = [alone]
        update.results[0].apply(trainer.memory)
    if reason == Reason.ROW_TIMEOUT:
        read = reads_of(env, sector, mark)[0]
        await wait_until(env, lambda: env.cycle > read.due + 20, 2 * LATE, "the late response", poll=16)
        low, high = env.expected_late
        env.expected_late = (low + 1, high + 1)
    await env.check()
    clear_sector_faults(env)
    record = update.record
    note = f", forward job {Status(forward.record.status).name}" if forward is not None else ""
    dut._log.info(f"{Reason(reason).name} on {place}{' merged' if merged else ''}: sector {sector:#x} read "
                  f"{reads} times{note}; record {Status(record.status).name} "
                  f"{Reason(record.reason).name} entry {record.bag} INDEX {record.index} ROW_BAG {record.row_bag}, "
                  f"{record.bags_out} entries out, {record.bags_poisoned} rows not written")
    if merged and reads != 1:
        times = [(read.accepted, read.due) for read in reads_of(env, sector, mark)]
        dut._log.warning(f"the {place} read was not shared: reads of sector {sector:#x} accepted and due at "
                         f"{times}")


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_update_row_read_errors(dut):
    """SLVERR, DECERR and a retired read with a late response on a gradient row and on a trained row, each on a
    read of its own and on one that another lookup shares: the entry writes no row, its record names INDEX c
    or r, BAG u and ROW_BAG, the job completes ERROR with ENTRIES_OUT and ROWS_NOT_WRITTEN, and the next
    entry runs."""
    env, trainer = await start(dut, 403, queues=(0, 1), max_cycles=200_000)
    for address in (regs.WDOG_RD0, regs.WDOG_RD1):
        await env.write(address, WATCHDOG)
    env.hbm.set_latency(20, 60)
    # One sector per row, of the trained table and of the gradients
    table = await trainer.table(7, 64, 12, stride=64)
    grad = (*trainer.gradients(16, 12, stride=64), 16)
    tags = tag_counter(0x4300)
    for reason, place, merged in ROW_CASES:
        await row_read_case(env, trainer, tags, table, grad, reason, place, merged)
    await env.finish()
    trainer.check_tables()
    await check_idle_resources(env)


# Single and double errors in the RAMs an entry passes through

def aligned_arrays(trainer, desc, offsets, rows):
    """Place the offsets and ROWS of an UPDATE at sector boundaries, so the first word of each holds element 0."""
    size = desc.elem_bytes
    desc.offsets = trainer.write_array(offsets, size, 0)
    desc.rows = trainer.write_array(rows, size, 0)


async def arm(env, ram, double):
    bit = 2 * env.rng.randrange(8)
    await env.write(regs.ECC_INJECT, ram | (int(double) << 8) | (bit << 16) | (1 << 31))
    return bit


def expect_count(env, ram, double, exact=True):
    low_single, low_double, high_double = env.expected_ecc.get(ram, (0, 0, 0))
    env.expected_ecc[ram] = (low_single + int(not double), low_double + int(double), high_double + int(double))
    if exact:
        env.exact_single.add(ram)


async def ecc_entry_case(env, trainer, tags, table, grad, ram, double, variant):
    """One error in the RAM, written by the first entry of an UPDATE of four and read back by it.

    variant "grad" gives entry 0 one gradient row, so the first gather buffer, accumulator, metadata and update
    buffer words are those of G(0); "row" gives it none, so they are those of W(0). "row_late" arms the update
    buffer once G(0)'s beat is in, with W(0)'s row 300 cycles late and the other entries' 600. The cache cases
    fill the trained row's line by a forward job with the error armed, and W(0) hits it."""
    address, stride, grad_rows = grad
    rows = sorted(env.rng.sample(range(table.last_row + 1), 4))
    first = env.rng.randrange(grad_rows)
    others = [c for c in range(grad_rows) if c != first]
    lists = [[] if variant == "row" else [first]] + [[env.rng.choice(others)] for _ in range(3)]
    desc = trainer.make_update(8, rows, lists, grad, next(tags))
    row_sector = table.row_address(rows[0]) // SECTOR

    if ram in (Ram.TAG, Ram.DATA):
        await env.submit(0, JobDesc(opcode=2, tag=next(tags), inv_start=SECTOR * row_sector,
                                    inv_end=SECTOR * row_sector + SECTOR))
        await env.check()
        await arm(env, ram, double)
        mark = len(env.hbm.log)
        await env.submit(0, env.make_job(8, [[rows[0]]], next(tags)))
        await env.check()
        if [read.address // SECTOR for read in env.hbm.log[mark:]] != [row_sector]:
            env.fail(f"the forward job did not fill row {rows[0]}'s line alone")
        expect_count(env, ram, double)
        if double:
            env.expected_errors.append(ErrorRecord(CACHE_REASONS[ram], 0, 0, 0, 0, None))
        await trainer.submit(0, desc)
    else:
        # Every other row of the job comes later, so the first word written is entry 0's
        delay = 600 if variant == "row_late" else 300
        late = [table.row_address(row) // SECTOR for row in rows[1:]]
        late += [(address + stride * c) // SECTOR for lst in lists[1:] for c in lst]
        for sector in late:
            env.hbm.delays[sector] = delay
        if variant != "row":
            env.hbm.delays[row_sector] = 300
        if variant != "row_late":
            await arm(env, ram, double)
        expect_count(env, ram, double)
        if double and ram in (Ram.ROB, Ram.META):
            reason = Reason.ROB_ECC if ram == Ram.ROB else Reason.META_ECC
            if variant == "grad":
                env.model.failed_rows = {(0, first): reason}
            else:
                env.model.row_faults[row_sector] = reason
        if double and ram in (Ram.ACC, Ram.UPD):
            place = {"grad": "grad", "row": "row", "row_late": "row"}[variant]
            env.model.failed_entries = {0: [place if ram == Ram.ACC else f"{place}_buffer"]}
        mark = len(env.hbm.log)
        await trainer.submit(0, desc)
        if variant == "row_late":
            sector = (address + stride * first) // SECTOR
            await wait_until(env, lambda: reads_of(env, sector, mark), 20_000, "G(0)'s read", poll=1)
            read = reads_of(env, sector, mark)[0]
            await wait_until(env, lambda: env.cycle > read.due + 120, 1_000, "G(0)'s beat", poll=1)
            await arm(env, ram, double)
        env.model.failed_rows = {}
        env.model.row_faults.clear()
        env.model.failed_entries = {}
    await env.check()
    env.hbm.delays.clear()
    if await env.read(regs.ECC_INJECT) >> 31:
        env.fail("ARM is still set after the UPDATE")


async def ecc_csr_case(env, trainer, tags, table, grad, double, array):
    """One error in an offset, index or weight buffer word of an UPDATE: the first-pass beat holding offset 0
    or ROWS[0] ("first"), or the second-pass CONTRIB or weight beat of entry 0, armed while its read is held."""
    rows = sorted(env.rng.sample(range(table.last_row + 1), 4))
    lists = [[env.rng.randrange(grad[2])] for _ in range(4)]
    desc = trainer.make_update(8, rows, lists, grad, next(tags), weights=True if array == "weights" else None)
    expect_count(env, Ram.CSRBUF, double, exact=False)
    if array == "first":
        aligned_arrays(trainer, desc, [0, 1, 2, 3, 4], rows)
        await arm(env, Ram.CSRBUF, double)
        if double:
            await env.submit(0, desc, results=[first_pass_rejection(env, 0, desc, Reason.CSR_ECC, 0)])
        else:
            await trainer.submit(0, desc)
        await env.check()
        return
    start = getattr(desc, array)
    env.ctrl_faults.append(Fault(start, start + 4, hold=True))
    held = len(env.ctrl_delayed)
    if double:
        job = await submit_early(env, trainer, 0, desc, rejected(Reason.CSR_ECC, "bag", 0))
    else:
        job = await trainer.submit(0, desc)
    await wait_until(env, lambda: len(env.ctrl_delayed) > held, 20_000, f"the {array} read", poll=2)
    # The other reads of the second pass land before the held one is let go
    await env.idle(200)
    await arm(env, Ram.CSRBUF, double)
    env.ctrl_read.responder.release()
    await env.check()
    dut = env.dut
    record = job.record
    dut._log.info(f"{array} {'double' if double else 'single'}: record {Status(record.status).name} "
                  f"{Reason(record.reason).name} INDEX {record.index}, {record.bags_out} entries out")


CACHE_REASONS = {Ram.TAG: Reason.CACHE_TAG_ECC, Ram.DATA: Reason.CACHE_DATA_ECC}
ECC_CASES = [(Ram.TAG, "row"), (Ram.DATA, "row"), (Ram.ROB, "grad"), (Ram.ROB, "row"), (Ram.ACC, "grad"),
             (Ram.ACC, "row"), (Ram.META, "grad"), (Ram.UPD, "grad"), (Ram.UPD, "row_late")]
CSR_CASES = ["first", "contrib", "weights"]


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_update_ecc_matrix(dut):
    """A single and a double error in each RAM a training entry passes through: the cache tag and data words a
    row bag hits, the gather buffer, accumulator and update buffer words of G(0) and W(0), the metadata word of
    G(0), and the offset, index and weight buffer words of both passes. Singles are corrected and counted, doubles give their
    record and count, and the entry writes no row where the error poisons it."""
    env, trainer = await start(dut, 404, max_cycles=300_000)
    install(env)
    env.hbm.set_fixed_latency(40)
    table = await trainer.table(8, 64, 12, stride=64)
    grad = (*trainer.gradients(16, 12, stride=64), 16)
    tags = tag_counter(0x4400)
    cases = [(ram, variant, double) for ram, variant in ECC_CASES for double in (False, True)]
    cases += [(Ram.CSRBUF, array, double) for array in CSR_CASES for double in (False, True)]
    for ram, variant, double in cases:
        name = f"{ram.name} {variant} {'double' if double else 'single'}"
        # The lookups of an UPDATE ended early are not known
        early = ram == Ram.CSRBUF and double and variant != "first"
        if early:
            env.lookups = None
        try:
            if ram == Ram.CSRBUF:
                await ecc_csr_case(env, trainer, tags, table, grad, double, variant)
            else:
                await ecc_entry_case(env, trainer, tags, table, grad, ram, double, variant)
        except AssertionError as error:
            env.fail(f"{name}: {error}")
        dut._log.info(f"{name}: passed")
        if early:
            await env.count_lookups()
    await env.finish()
    trainer.check_tables()
