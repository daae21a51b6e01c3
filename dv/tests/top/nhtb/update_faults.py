"""UPDATEs that meet faults: early ends, row read faults and the resets around them."""

import bisect
from dataclasses import replace
from types import SimpleNamespace

from cocotb.triggers import ClockCycles, RisingEdge

from nh_model import CompletionRecord, EarlyEnd, ErrorRecord, Reason, Status, bag_of_position

from . import regs
from .hbm import DECERR, SLVERR

# Entries that can be open at an early end (k - j)
OPEN_ENTRIES = 9
SECTOR = 64
ROW_RESPONSES = {Reason.ROW_SLVERR: SLVERR, Reason.ROW_DECERR: DECERR}


def install(env):
    """Let the scoreboard take an UPDATE that ends early as its Expect.early allows.

    Call again after a test replaces the scoreboard.
    """
    board = env.scoreboard
    full_check = board._check_update

    def check(job):
        early = job.early
        if early is not None and (job.record.status, job.record.reason) == (early.status, early.reason):
            job.ended_early = True
            return check_early_update(env, full_check, job)
        return full_check(job)

    board._check_update = check


def entries_written(result, writes):
    """Entries of a full-run result whose row bytes the observed writes touch, in entry order."""
    table = result.table
    size = 4 * table.dim + 4
    starts = [table.row_address(row) for row in result.rows]
    touched = set()
    for _, address, data in writes:
        end = address + len(data)
        first = max(bisect.bisect_right(starts, address - size), 0)
        for entry in range(first, len(starts)):
            if starts[entry] >= end:
                break
            if address < starts[entry] + size:
                touched.add(entry)
    return sorted(touched)


def check_early_update(env, full_check, job):
    """Problems with an UPDATE that ended early, against the full run in job.results[0].

    Entries 0 to j-1 are as in the full run and j to k-1 write no row, with
    k - j at most 9 and the bound that the cause puts on j and k. Records of
    entries below the least possible j are required, those of the open
    entries optional.
    """
    result = job.results[0]
    record = job.record
    early = job.early
    entries = result.desc.entries
    problems = []
    count = record.bags_out
    if count > entries:
        problems.append(f"ENTRIES_OUT {count} of an UPDATE of {entries} entries")
        count = entries
    written = entries_written(result, job.writes) if result.rows else []
    done = set(written)
    full = [entry.written for entry in result.entries]
    beyond = [entry for entry in written if entry >= count]
    if beyond:
        problems.append(f"entry {beyond[0]} wrote its row, but ENTRIES_OUT is {count}")
    extra = [entry for entry in written if not full[entry]]
    if extra:
        problems.append(f"entry {extra[0]} wrote its row, which the full run does not write")
    if record.bags_poisoned != count - len([entry for entry in written if entry < count]):
        problems.append(f"ROWS_NOT_WRITTEN {record.bags_poisoned} with {count} entries out and "
                        f"{len(written)} rows written")

    # j: past every row written, below the first entry that the full run writes and this one did not
    low = max(written[-1] + 1 if written else 0, count - OPEN_ENTRIES, 0)
    high = next((entry for entry in range(count) if full[entry] and entry not in done), count)
    position = record.index
    if early.cause == "abort":
        if position:
            problems.append(f"record INDEX {position:#x} after an abort")
        high = min(high, entries - 1)
    elif early.cause == "bag":
        failed = bag_of_position(result.offsets, position)
        if failed is None:
            problems.append(f"record INDEX {position} lies in no entry's contributions")
            failed = count
        elif early.first_position is not None and position != max(early.first_position, result.offsets[failed]):
            problems.append(f"record INDEX {position}, but the failed read starts at position "
                            f"{early.first_position} and entry {failed} at {result.offsets[failed]}")
        if failed >= count:
            problems.append(f"entry {failed}, the one the failed read was for, did not reach the output")
        high = min(high, failed)
    elif early.cause == "rows":
        if early.first_position is not None and position != max(early.first_position, 0):
            problems.append(f"record INDEX {position}, but the failed ROWS read starts at position "
                            f"{early.first_position}")
        if count > position:
            problems.append(f"{count} entries out after the ROWS read at position {position} failed")
    elif early.cause == "offsets":
        if early.first_position is not None and position != max(early.first_position, 0):
            problems.append(f"record INDEX {position}, but the failed offsets read starts at position "
                            f"{early.first_position}")
        if count > max(position - 1, 0):
            problems.append(f"{count} entries out after the offsets failed at position {position}")
    if low > high:
        problems.append(f"no first open entry j fits: {count} entries out, rows written "
                        f"{written[:4]}{'...' if len(written) > 4 else ''}, so j from {low} to {high}")
    low = min(low, count)

    least = sum(entry.grad_bag.skipped for entry in result.entries[:low])
    most = sum(entry.grad_bag.skipped for entry in result.entries[:count])
    if not least <= record.skipped <= most:
        problems.append(f"SKIPPED {record.skipped}, expected {least} to {most}")
    for entry in result.entries[:low]:
        env.expected_errors.extend(entry.errors)
    for entry in result.entries[low:count]:
        env.optional_errors.extend(entry.errors)
    job.first_open = low

    # The record's other fields, and the rows written byte for byte, through the full check
    expected = CompletionRecord(status=early.status, opcode=result.desc.opcode, reason=early.reason,
                                queue=job.queue, tag=result.desc.tag, bags_out=count,
                                bags_poisoned=record.bags_poisoned, skipped=record.skipped, index=position)
    full_writes = [entry.entry for entry in result.entries if entry.written]
    kept = [write for entry, write in zip(full_writes, result.writes) if entry in done]
    trimmed = replace(result, completion=expected, writes=kept)
    # The view holds the trimmed run, so the full check takes it as a run without an early end
    view = SimpleNamespace(results=[trimmed], record=record, writes=job.writes, bresp_times=job.bresp_times,
                           record_time=job.record_time, matched=None, early=None, label=job.label,
                           queue=job.queue)
    problems += full_check(view)
    env.dut._log.info(f"{job.label}: ended early with REASON {Reason(record.reason).name}, INDEX {position}, "
                      f"{count} entries out, {len(written)} rows written, j from {low} to {high}")
    return problems


async def submit_early(env, trainer, queue, desc, early, ring=True, results=None):
    """Submit an UPDATE that may end early. Its rows are not laid over the model's memory, since only the run
    shows which it writes, so jobs that read them must be submitted after its record."""
    if results is None:
        results = [env.model.run(desc, queue, env.tables.get(desc.table))]
    job = await env.submit(queue, desc, results=results, early=early, ring=ring)
    trainer.updates.append(job)
    return job


# Row read faults

def fail_sector(env, sector, reason, late=None):
    """Make every read of a sector fail with SLVERR or DECERR, or its next read answer late cycles after it
    was accepted (a retirement for ROW_TIMEOUT), and tell the model."""
    if reason == Reason.ROW_TIMEOUT:
        env.hbm.delays[sector] = late
    else:
        env.hbm.errors[sector] = ROW_RESPONSES[reason]
    env.model.row_faults[sector] = reason


def clear_sector_faults(env):
    env.hbm.errors.clear()
    env.hbm.delays.clear()
    env.model.row_faults.clear()


def reads_of(env, sector, after=0):
    return [read for read in env.hbm.log[after:] if read.address // SECTOR == sector]


# Queue control

async def wait_paused(env, queue, max_cycles=40_000):
    start = env.cycle
    while not await env.qread(queue, regs.QSTATUS) & regs.QSTATUS_PAUSED:
        if env.cycle - start > max_cycles:
            env.fail(f"queue {queue} not PAUSED {max_cycles} cycles after the abort")
        await ClockCycles(env.dut.clk, 8)


async def wait_reset_done(env, queue, max_cycles=40_000):
    start = env.cycle
    while await env.qread(queue, regs.QSTATUS) & regs.QSTATUS_RESETTING:
        if env.cycle - start > max_cycles:
            env.fail(f"queue {queue} still RESETTING {max_cycles} cycles after the reset")
        await ClockCycles(env.dut.clk, 8)


async def wait_cycles(env, cycles):
    if cycles:
        await ClockCycles(env.dut.clk, cycles)
    else:
        await RisingEdge(env.dut.clk)


def aborted(cause="abort"):
    return EarlyEnd(Status.ABORTED, Reason.ABORTED, cause)


def rejected(reason, cause, first_position=None):
    return EarlyEnd(Status.REJECTED, reason, cause, first_position)


def first_pass_rejection(env, queue, desc, reason, position):
    """The result of an UPDATE rejected in its first pass: no entry, no row, one record."""
    result = env.model.run(desc, queue, env.tables.get(desc.table))
    completion = CompletionRecord(status=Status.REJECTED, opcode=desc.opcode, reason=reason, queue=queue,
                                  tag=desc.tag, index=position)
    record = ErrorRecord(reason, queue, desc.tag, 0, desc.table, position)
    return replace(result, completion=completion, errors=[record], entries=[], writes=[])
