"""Top-level tests of offsets and indices inside a beat: an order fault in lane 0, a double error where a bag starts."""

import cocotb
from cocotb.triggers import ClockCycles
from cocotb.utils import get_sim_time

from nh_model import EarlyEnd, Fmt, JobDesc, Pool, Ram, Reason, Status
from nhtb import regs
from nhtb.common import tag_counter, wait_until
from nhtb.ctrl import Fault
from nhtb.env import Env
from nhtb.resources import check_idle_resources


# Offset order in the first lane of a beat

def offsets_job(env, table, tag, offsets, idx64=0):
    """A job with the offsets as given, at a 64-byte aligned address, and indices enough for them."""
    size = 8 if idx64 else 4
    offsets_at = env.alloc(size * len(offsets), 64)
    env.mem.write(offsets_at, b"".join((o & ((1 << 8 * size) - 1)).to_bytes(size, "little") for o in offsets))
    count = max([o for o in offsets if 0 <= o < 1 << 20] + [1])
    indices_at = env.alloc(size * count, 64)
    env.mem.write(indices_at, b"".join((k % 8).to_bytes(size, "little") for k in range(count)))
    return JobDesc(opcode=1, table=table, tag=tag, bags=len(offsets) - 1, offsets=offsets_at, indices=indices_at,
                   idx64=idx64, dest=1)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_offsets_order_at_beat_start(dut):
    """An offset below its predecessor in the first lane of a 32-byte beat is OFFSET_ORDER, in both widths."""
    env = await Env.create(dut, seed=22, max_cycles=100_000)
    await env.setup_queue(0)
    await env.write_table(0, env.new_table(8, 8, Fmt.FP32))
    tag = 0x600
    good = list(range(0, 41, 2))
    # Lane 0 of the second and third beat: offsets 8 and 16 of int32, 4 and 8 of int64
    for idx64, positions in ((0, (8, 16)), (1, (4, 8))):
        for position in positions:
            bad = list(good)
            bad[position] = bad[position - 1] - 1
            tag += 1
            job = await env.submit(0, offsets_job(env, 0, tag, bad, idx64))
            if job.results[0].completion.status != Status.REJECTED:
                env.fail(f"offsets {bad} are not malformed in the model")
            tag += 1
            await env.submit(0, env.make_job(0, [[1, 2], [3]], tag, dest=1))
    await env.finish()


# Index beat double error

class StartsIn(Fault):
    """A fault for every read that starts in a byte range."""

    def matches(self, number, address, length):
        return self.start <= address < self.end


async def index_beat_case(env, queue, tags, idx64, held="indices"):
    """Bag 0 starts inside a beat of the index or weight array, and that beat takes a double error.

    Every read of the held array waits until the reads before it are
    answered, the error is armed, and the reads are released oldest first.
    The first is bag 0's first read, so the record's INDEX must be o[0], not
    the start of the beat. Every bag is long, so that its slot reads it and
    no short-bag stream read comes first.
    """
    size = 8 if idx64 else 4
    element = size if held == "indices" else 4
    first = 32 // size + 32 // size // 2 + 1
    lengths = [27, 10, 30, 9]
    offsets = [first]
    for length in lengths:
        offsets.append(offsets[-1] + length)
    indices = [env.rng.randrange(64) for _ in range(offsets[-1])]
    weights = [env.rng.getrandbits(1) << 31 | env.rng.randint(118, 130) << 23 | env.rng.getrandbits(23)
               for _ in indices]
    offsets_at = env.alloc(size * len(offsets), 64)
    indices_at = env.alloc(size * len(indices), 64)
    weights_at = env.alloc(4 * len(weights), 64)
    mask = (1 << 8 * size) - 1
    env.mem.write(offsets_at, b"".join((o & mask).to_bytes(size, "little") for o in offsets))
    env.mem.write(indices_at, b"".join((i & mask).to_bytes(size, "little") for i in indices))
    env.mem.write(weights_at, b"".join(w.to_bytes(4, "little") for w in weights))
    if held == "indices":
        desc = env.make_job(0, [[]] * len(lengths), next(tags), idx64=idx64, dest=1)
    else:
        desc = env.make_job(0, [[]] * len(lengths), next(tags), pool=Pool.WSUM, idx64=idx64, weights=[], dest=1)
    desc.offsets, desc.indices, desc.weights = offsets_at, indices_at, weights_at
    array = getattr(desc, held)
    beat_of_first = array + first * element // 32 * 32

    early = EarlyEnd(Status.REJECTED, Reason.CSR_ECC, "bag")
    env.ctrl_faults.append(StartsIn(array, array + element * len(indices), hold=True, uses=1000))
    held_before = len(env.ctrl_delayed)
    job = await env.submit(queue, desc, early=early)
    responder = env.ctrl_read.responder
    await wait_until(env, lambda: len(env.ctrl_delayed) > held_before, 5_000, f"the first read of the {held}")
    await wait_until(env, lambda: responder.waiting == len(responder.held) and env.ctrl_read.r_channel.idle(),
                     2_000, "the reads before it answered")
    await ClockCycles(env.dut.clk, 20)

    bit = 2 * env.rng.randrange(8)
    armed_at = get_sim_time("ns")
    await env.write(regs.ECC_INJECT, Ram.CSRBUF | (1 << 8) | (bit << 16) | (1 << 31))
    env.ctrl_faults.clear()
    _, address, beats = env.ctrl_delayed[held_before]
    held_reads = {(rid, start) for rid, start, _ in env.ctrl_delayed[held_before:]}
    others = [read for read in env.ctrl_reads if read[0] >= armed_at and (read[1], read[2]) not in held_reads]
    responder.release()
    if others:
        env.fail(f"a control read at {others[0][2]:#x} came while the error was armed, so it may have taken it")
    if address != beat_of_first:
        env.fail(f"the first {held} read starts at {address:#x}, not at the beat of o[0] ({beat_of_first:#x})")
    early.first_position = (address - array) // element
    env.dut._log.info(f"first {held} read of {beats} beats from position {early.first_position}, o[0] {first}")
    await env.wait_jobs()
    if job.record.index != first:
        env.fail(f"CSR_ECC record INDEX {job.record.index}, expected o[0] = {first}")
    low_single, low_double, high_double = env.expected_ecc.get(Ram.CSRBUF, (0, 0, 0))
    env.expected_ecc[Ram.CSRBUF] = (low_single, low_double + 1, high_double + 1)
    await env.check()
    await check_idle_resources(env)

    # The next job of the queue runs normally
    await env.submit(queue, env.make_job(0, [[1, 2, 3], [4]], next(tags), idx64=idx64, dest=1))
    await env.check()


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def test_index_beat_double_error(dut):
    """A double error in the index or weight beat where an open bag starts: CSR_ECC with INDEX the bag's first position."""
    env = await Env.create(dut, seed=46, max_cycles=20_000)
    await env.setup_queue(0)
    await env.write_table(0, env.new_table(64, 16, Fmt.FP32))
    tags = tag_counter(0x4600)
    await index_beat_case(env, 0, tags, idx64=0)
    await index_beat_case(env, 0, tags, idx64=1)
    await index_beat_case(env, 0, tags, idx64=0, held="weights")
    await env.finish()
    await check_idle_resources(env)


# A failed offsets read and malformed offsets in the first pass

async def failed_read_case(env, queue, tags, offsets, idx64, fault_position, expected, first_delay=0,
                           read_error_free=False, **fault):
    """Offsets with a fault on the read of fault_position; expected is the (reason, INDEX) of the rejection.
    With read_error_free the failed read's own CSR_READ, at the read's first position, is allowed as well."""
    size = 8 if idx64 else 4
    desc = offsets_job(env, 0, next(tags), offsets, idx64)
    start = desc.offsets + size * fault_position
    failing = Fault(start, start + size, **fault)
    env.ctrl_faults.append(failing)
    if first_delay:
        env.ctrl_faults.append(Fault(desc.offsets, desc.offsets + size, delay=first_delay))
    reads_before = len(env.ctrl_reads)
    result = env.model.run(desc, queue, env.tables[0], offsets_failure=(Reason.CSR_READ, fault_position))
    if (result.completion.reason, result.completion.index) != expected:
        env.fail(f"the model gives {Reason(result.completion.reason).name} INDEX {result.completion.index}, "
                 f"expected {Reason(expected[0]).name} INDEX {expected[1]}")
    results = [result]
    if read_error_free:
        # The read starts at a beat at most 16 beats before the fault; the record is checked against it below
        per_beat = 32 // size
        first = fault_position - fault_position % per_beat
        for position in range(first, max(first - 16 * per_beat, -1), -per_beat):
            results.append(env.model.run(desc, queue, env.tables[0], offsets_failure=(Reason.CSR_READ, position),
                                         earlier_offsets_first=False))
    job = await env.submit(queue, desc, results=results)
    await env.submit(queue, env.make_job(0, [[1, 2], [3]], next(tags), dest=1))
    await env.wait_jobs()
    issued = failing not in env.ctrl_faults.faults
    env.ctrl_faults.clear()
    reads = [(address, beats) for _, _, address, beats in env.ctrl_reads[reads_before:]
             if desc.offsets <= address < desc.offsets + size * len(offsets)]
    failed = [(address, beats) for address, beats in reads if address <= start < address + 32 * beats]
    if read_error_free and job.record.reason == Reason.CSR_READ:
        read_start = (failed[0][0] - desc.offsets) // size if failed else None
        if job.record.index != read_start:
            env.fail(f"CSR_READ with INDEX {job.record.index}, but the failed read starts at position {read_start}")
    env.dut._log.info(f"offsets reads (position, beats) "
                      f"{[((address - desc.offsets) // size, beats) for address, beats in reads]}, fault on the "
                      f"read of position {fault_position} {'issued' if issued else 'never issued'}: record "
                      f"{Reason(job.record.reason).name} INDEX {job.record.index}, {job.record.bags_out} bags out")
    return desc, issued, reads, failed


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_offsets_read_error_with_bad_offsets(dut):
    """Malformed offsets in a read whose later beat fails give CSR_READ at the read's start; in a whole earlier read,
    either OFFSET_ORDER at their own position or the failed read's CSR_READ."""
    env = await Env.create(dut, seed=48, max_cycles=150_000)
    await env.setup_queue(0)
    await env.setup_queue(1)
    await env.write_table(0, env.new_table(8, 8, Fmt.FP32))
    tags = tag_counter(0x4800)

    # o[3] < o[2] in the first beat of the first read, and a later beat of that read fails
    for number, (idx64, response, from_beat, gap) in enumerate(((0, "slverr", 1, 0), (0, "decerr", 2, 40),
                                                                (1, "slverr", 1, 40), (1, "slverr", 3, 0))):
        offsets = list(range(0, 61, 2))
        offsets[3] = offsets[2] - 1
        desc, _, _, failed = await failed_read_case(env, number % 2, tags, offsets, idx64, 0, (Reason.CSR_READ, 0),
                                              response=response, from_beat=from_beat, beat_gap=gap)
        if not failed or failed[0][0] != desc.offsets:
            env.fail("the first offsets read does not start at position 0")
        if failed[0][1] <= from_beat:
            env.fail(f"the first offsets read has {failed[0][1]} beats, so no beat failed after beat 0")
        await env.check()

    # The same offsets with the error on the last read, so the read holding o[3] arrives whole. With
    # first_delay the first read is answered late, after the failed one. Which of the two rejects the job
    # is free.
    for number, (idx64, first_delay) in enumerate(((0, 0), (0, 300), (1, 0), (1, 300))):
        bags = 100 if idx64 else 200
        offsets = list(range(0, 2 * bags + 1, 2))
        offsets[3] = offsets[2] - 1
        _, issued, reads, _ = await failed_read_case(env, number % 2, tags, offsets, idx64, bags,
                                                       (Reason.OFFSET_ORDER, 3), first_delay, read_error_free=True,
                                                       response="slverr")
        if len(reads) < 2 and issued:
            env.fail(f"the offsets of {bags} bags took {len(reads)} reads")
        if first_delay and not issued:
            env.fail("the last offsets read was never issued while the first was held, so the case was not made")
        await env.check()
    await env.finish()
    await check_idle_resources(env)
