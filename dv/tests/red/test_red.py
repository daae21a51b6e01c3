"""nh_red bench: interleaved bags against the reference pooling, with backpressure and ECC errors.

The UPDATE tests send each entry's gradient bag and row bag, and check that the
row bag's row leaves unchanged with its momentum, row number and row_bag set.
"""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

import red_model as rm
from nh_structs import (
    ECC_COUNT, ECC_INJECT, ERR_ABORTED, ERR_ACC_ECC, ERR_EVENT, FINAL_BEAT, JOB_CTX, LANE_BEAT, LANES, NUM_JOB_SLOTS,
    RAM_ACC, job_ctx, pack_lanes, unpack_lanes,
)

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", os.environ.get("RED_SEED", "1")))
ACC_CODE_W = 1152
# ECC_INJECT uses the low bits of BIT that address the word, and a bit past the word flips nothing
ACC_BIT_MASK = (1 << (ACC_CODE_W - 1).bit_length()) - 1


def flips(bit):
    return (bit & ACC_BIT_MASK) < ACC_CODE_W


async def start(dut):
    cocotb.start_soon(Clock(dut.i_clk, 2500, unit="ps").start())
    LANE_BEAT.check_port(dut.i_beat)
    FINAL_BEAT.check_port(dut.o_final)
    JOB_CTX.check_port(dut.i_job_ctx, NUM_JOB_SLOTS)
    await reset(dut)


async def reset(dut, cycles=3):
    dut.i_rst_n.value = 0
    dut.i_beat_valid.value = 0
    dut.i_beat.value = 0
    dut.i_final_ready.value = 0
    dut.i_err_ready.value = 0
    dut.i_ecc_inject.value = 0
    for _ in range(cycles):
        await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    await FallingEdge(dut.i_clk)


def set_jobs(dut, jobs):
    contexts = [0] * NUM_JOB_SLOTS
    for job in jobs:
        contexts[job.job_slot] = job_ctx(job.queue, job.tag, job.table_id, job.dim, job.pool,
                                         update=int(job.update))
    dut.i_job_ctx.value = pack_lanes(contexts, JOB_CTX.width)


class Run:
    """Drive one token stream and record what comes out."""

    def __init__(self, dut, rng, gap_rate=0.1, ready_rate=0.7, err_ready_rate=0.5):
        self.dut = dut
        self.rng = rng
        self.gap_rate = gap_rate
        self.ready_rate = ready_rate
        self.err_ready_rate = err_ready_rate
        self.finals = []
        self.errors = []
        self.single = 0
        self.double = 0
        self.cycle = 0
        self.accepted = []
        self.inject_done = 0
        self.quiet = 0
        self.force_ready = False

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.i_clk)
            self.cycle += 1
            if int(dut.o_final_valid.value) and int(dut.i_final_ready.value):
                self.finals.append(FINAL_BEAT.unpack(dut.o_final.value.to_unsigned()))
                self.quiet = 0
            else:
                self.quiet += 1
            if int(dut.o_err_valid.value) and int(dut.i_err_ready.value):
                self.errors.append(ERR_EVENT.unpack(dut.o_err_event.value.to_unsigned()))
            count = ECC_COUNT.unpack(dut.o_ecc_count.value.to_unsigned())
            self.single += count["single"]
            self.double += count["double"]
            if int(dut.i_beat_valid.value) and int(dut.o_beat_ready.value):
                self.accepted.append(self.cycle)
            if int(dut.o_ecc_inject_done.value):
                self.inject_done += 1

    async def readies(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.i_clk)
            ready = self.force_ready or self.rng.random() < self.ready_rate
            dut.i_final_ready.value = int(ready)
            dut.i_err_ready.value = int(self.rng.random() < self.err_ready_rate)

    async def send(self, beat):
        dut = self.dut
        self.waited = 0
        while self.rng.random() < self.gap_rate:
            dut.i_beat_valid.value = 0
            await FallingEdge(dut.i_clk)
        dut.i_beat.value = LANE_BEAT.pack(**beat)
        dut.i_beat_valid.value = 1
        while True:
            await RisingEdge(dut.i_clk)
            accepted = int(dut.o_beat_ready.value)
            await FallingEdge(dut.i_clk)
            if accepted:
                break
            waited = getattr(self, "waited", 0) + 1
            self.waited = waited
            assert waited < 20000, "beat not accepted for 20,000 cycles"
        dut.i_beat_valid.value = 0

    async def drain(self, quiet_cycles=40, limit=20000):
        """Wait until nothing has come out for a while and the input is free."""
        self.force_ready = True
        start = self.cycle
        while not (self.quiet >= quiet_cycles and int(self.dut.o_beat_ready.value)
                   and self.cycle - (self.accepted[-1] if self.accepted else 0) >= quiet_cycles):
            await FallingEdge(self.dut.i_clk)
            assert self.cycle - start < limit, (
                f"reducer did not drain: quiet for {self.quiet} cycles, ready {self.dut.o_beat_ready.value}"
            )
        self.force_ready = False

    async def inject(self, double, bit):
        """Arm one flip of the next accumulator write, which the caller makes the next beat's."""
        await self.drain()
        self.dut.i_ecc_inject.value = ECC_INJECT.pack(arm=1 << RAM_ACC, double=int(double), bit_pos=bit)

    async def disarm_after_done(self, done_before, limit=200):
        start = self.cycle
        while self.inject_done == done_before:
            await FallingEdge(self.dut.i_clk)
            assert self.cycle - start < limit, "the armed injection was never used"
        self.dut.i_ecc_inject.value = 0

    async def wait_finals(self, count, limit=200000):
        start = self.cycle
        while len(self.finals) < count:
            await FallingEdge(self.dut.i_clk)
            assert self.cycle - start < limit, f"only {len(self.finals)} of {count} final beats came out"
        for _ in range(50):
            await FallingEdge(self.dut.i_clk)


def compare(dut, got, want):
    """Compare final beats field by field; data only on valid lanes of unpoisoned bags."""
    problems = []
    if len(got) != len(want):
        problems.append(f"{len(got)} final beats, expected {len(want)}")
    for number, (g, w) in enumerate(zip(got, want)):
        if w.get("eoj"):
            if not g["eoj"] or g["job_slot"] != w["job_slot"]:
                problems.append(f"beat {number}: expected end of job {w['job_slot']}, got {g}")
            continue
        fields = ("lane_valid", "chunk", "last_chunk", "job_slot", "bag", "count", "has_data", "poison", "reason",
                  "index", "eoj", "row_bag", "momentum")
        wrong = [f"{f}={g[f]:#x} want {w[f]:#x}" for f in fields if g[f] != w[f]]
        if not w["poison"]:
            lanes = unpack_lanes(g["data"], 32, LANES)
            for lane, value in enumerate(w["data"]):
                if lanes[lane] != value:
                    wrong.append(f"lane {lane} {lanes[lane]:#010x} want {value:#010x}")
                    if len(wrong) > 6:
                        break
        if wrong:
            problems.append(f"beat {number} (bag {w['bag']} chunk {w['chunk']}): " + ", ".join(wrong))
    for line in problems[:12]:
        dut._log.error(line)
    assert not problems, f"{len(problems)} final beats differ"


async def run_stream(dut, rng, jobs, open_bags=8, injects=None, interleave=False, **rates):
    """Drive the jobs' tokens in window order and check every final beat."""
    set_jobs(dut, jobs)
    order, bags = rm.window_order(jobs, rng, open_bags, interleave=interleave)
    run = Run(dut, rng, **rates)
    cocotb.start_soon(run.monitor())
    cocotb.start_soon(run.readies())
    injects = injects or {}
    singles = doubles = 0
    beat_number = 0
    for entry in order:
        for beat in rm.beats_of(entry):
            if beat_number in injects:
                double, bit = injects[beat_number]
                bag = entry[0]
                await run.inject(double, bit)
                done_before = run.inject_done
                await run.send(beat)
                await run.disarm_after_done(done_before)
                if not flips(bit):
                    pass
                elif double:
                    bag.ecc_poison = True
                    doubles += 1
                else:
                    singles += 1
            else:
                await run.send(beat)
            beat_number += 1
    want = rm.expected_finals(order)
    await run.wait_finals(len(want))
    compare(dut, run.finals, want)
    return run, bags, singles, doubles


def make_jobs(rng, count, dims=None, pools=None, rows=(0, 6), **bag_args):
    jobs = []
    for number in range(count):
        dim = rng.choice(dims or [4, 8, 28, 32, 36, 60, 64, 96, 128, 256, 512])
        pool = rng.choice(pools or [rm.POOL_SUM, rm.POOL_WSUM, rm.POOL_MEAN, rm.POOL_MAX])
        job = rm.Job(job_slot=number % NUM_JOB_SLOTS, pool=pool, dim=dim, queue=rng.randrange(8),
                     tag=rng.getrandbits(16), table_id=rng.randrange(64))
        for _ in range(rng.randint(0, 5) if count > 1 else 6):
            job.bags.append(rm.random_bag(rng, dim, rng.randint(*rows), **bag_args))
        jobs.append(job)
    return jobs


@cocotb.test()
async def modes_and_dims(dut):
    """Every pooling mode at dimensions from 4 to 512, eight bags open, random backpressure."""
    await start(dut)
    rng = random.Random(SEED)
    for pool in (rm.POOL_SUM, rm.POOL_WSUM, rm.POOL_MEAN, rm.POOL_MAX):
        for dim in (4, 32, 36, 64, 100, 512):
            job = rm.Job(job_slot=rng.randrange(NUM_JOB_SLOTS), pool=pool, dim=dim, tag=rng.getrandbits(16))
            job.bags = [rm.random_bag(rng, dim, rng.randint(1, 5)) for _ in range(10 if dim <= 100 else 4)]
            await run_stream(dut, rng, [job])
            await reset(dut)


@cocotb.test()
async def slot_patterns(dut):
    """One to eight open bags, mixed jobs and modes, empty bags, skipped and out-of-range indices, row errors."""
    await start(dut)
    rng = random.Random(SEED + 1)
    for open_bags in range(1, 9):
        jobs = make_jobs(rng, 4, dims=[4, 32, 40, 64, 128], skip_rate=0.15, oor_rate=0.05, error_rate=0.05,
                         rows=(0, 7))
        await run_stream(dut, rng, jobs, open_bags=open_bags, gap_rate=0.2, ready_rate=0.5)
        await reset(dut)


@cocotb.test()
async def one_row_bags(dut):
    """Bags of one row and of no row back to back, so slots are reused as soon as possible."""
    await start(dut)
    rng = random.Random(SEED + 2)
    jobs = make_jobs(rng, 3, dims=[4, 32, 64], rows=(0, 1))
    for job in jobs:
        job.bags += [rm.random_bag(rng, job.dim, rng.randint(0, 1)) for _ in range(20)]
    await run_stream(dut, rng, jobs, gap_rate=0.0, ready_rate=0.9)


@cocotb.test()
async def ecc_injection(dut):
    """Single errors are corrected and counted; double errors poison only their bag and are reported."""
    await start(dut)
    rng = random.Random(SEED + 3)
    jobs = make_jobs(rng, 2, dims=[32, 64, 96], pools=[rm.POOL_SUM, rm.POOL_WSUM, rm.POOL_MAX], rows=(1, 6),
                     special_rate=0.0)
    for job in jobs:
        job.bags += [rm.random_bag(rng, job.dim, rng.randint(1, 6), special_rate=0.0) for _ in range(6)]
    order, _ = rm.window_order(jobs, random.Random(0))
    total = sum(len(rm.beats_of(entry)) for entry in order)
    # Several injections of each kind, at most one per bag so each bag's outcome is clear
    targets = {}
    used_bags = set()
    row_beats = []
    number = 0
    for entry in order:
        for _ in rm.beats_of(entry):
            if entry[0] != "eoj" and entry[1].kind == "row":
                row_beats.append((number, id(entry[0])))
            number += 1
    rng.shuffle(row_beats)
    for beat_number, bag_id in row_beats:
        if bag_id in used_bags or len(targets) >= 12:
            continue
        used_bags.add(bag_id)
        double = len(targets) % 2 == 1
        bit = rng.randrange(0, 2048) & ~1 if double else rng.randrange(0, 2048)
        targets[beat_number] = (double, bit)
    assert total > 0
    run, bags, singles, doubles = await run_stream(
        dut, random.Random(0), jobs, injects=targets, gap_rate=0.1, ready_rate=0.7, err_ready_rate=0.3
    )
    dut._log.info("%d single and %d double injections; counted %d single, %d double, %d error events",
                  singles, doubles, run.single, run.double, len(run.errors))
    assert run.single == singles, f"ECC single count {run.single}, injected {singles}"
    assert run.double == doubles, f"ECC double count {run.double}, injected {doubles}"
    want_events = sorted(
        (ERR_ACC_ECC, bag.job.queue, bag.job.tag, bag.number, bag.job.table_id, 0) for bag in bags if bag.ecc_poison
    )
    got_events = sorted(tuple(e[f] for f in ("reason", "queue", "job_tag", "bag", "table_id", "index"))
                        for e in run.errors)
    assert got_events == want_events, f"error events {got_events}, expected {want_events}"


@cocotb.test()
async def ecc_injection_past_word(dut):
    """A BIT past the accumulator word, single or double, flips nothing: no count, no record, exact results."""
    await start(dut)
    rng = random.Random(SEED + 11)
    jobs = make_jobs(rng, 2, dims=[32, 64, 96], pools=[rm.POOL_SUM, rm.POOL_MAX], rows=(1, 4), special_rate=0.0)
    order, _ = rm.window_order(jobs, random.Random(0))
    row_beats = []
    number = 0
    for entry in order:
        for _ in rm.beats_of(entry):
            if entry[0] != "eoj" and entry[1].kind == "row":
                row_beats.append(number)
            number += 1
    bits = [ACC_CODE_W, ACC_CODE_W + 1, 2046, 2047] + [rng.randrange(ACC_CODE_W, 2048) for _ in range(4)]
    targets = {}
    for beat_number, bit in zip(rng.sample(row_beats, min(len(bits), len(row_beats))), bits):
        targets[beat_number] = (bit % 2 == 0 and len(targets) % 2 == 1, bit)
    assert targets
    run, _, singles, doubles = await run_stream(
        dut, random.Random(0), jobs, injects=targets, gap_rate=0.1, ready_rate=0.7, err_ready_rate=0.3
    )
    assert singles == doubles == 0
    assert run.inject_done == len(targets), f"{run.inject_done} injections used, {len(targets)} armed"
    assert run.single == 0 and run.double == 0, f"ECC counts {run.single} single, {run.double} double"
    assert not run.errors, f"error events {run.errors}"


@cocotb.test()
async def acc_error_behind_row_causes(dut):
    """A double error read by a later row of a bag that also has row causes: ACC_ECC is the bag's cause only alone."""
    await start(dut)
    rng = random.Random(SEED + 6)
    job = rm.Job(job_slot=1, pool=rm.POOL_SUM, dim=64, queue=3, tag=rng.getrandbits(16), table_id=5)
    # Per bag: the row cause before the injected row, after it, or none
    for number in range(12):
        tokens = [rm.Token("row", rng.getrandbits(32), [rm.random_value(rng, 0.0) for _ in range(job.dim)])
                  for _ in range(4)]
        placement = number % 3
        if placement == 0:
            tokens[0].poison_chunk = rng.randrange(rm.chunks(job.dim))
        elif placement == 1:
            tokens[3].poison_chunk = rng.randrange(rm.chunks(job.dim))
        if number % 4 == 3:
            tokens.insert(3, rm.Token("oor", rng.getrandbits(32)))
        job.bags.append(tokens)
    order, _ = rm.window_order([job], random.Random(0))
    # Inject into a chunk of each bag's second row, which its third row reads back
    targets = {}
    number = 0
    for entry in order:
        beats = rm.beats_of(entry)
        if entry[0] != "eoj" and entry[1] is entry[0].tokens[1]:
            targets[number + rng.randrange(len(beats))] = (True, rng.randrange(0, ACC_CODE_W) & ~1)
        number += len(beats)
    run, bags, _, doubles = await run_stream(
        dut, random.Random(0), [job], injects=targets, gap_rate=0.1, ready_rate=0.7, err_ready_rate=0.3
    )
    assert doubles == len(job.bags)
    assert run.double == doubles, f"ECC double count {run.double}, injected {doubles}"
    got = sorted((e["reason"], e["bag"]) for e in run.errors)
    assert got == sorted((ERR_ACC_ECC, bag.number) for bag in bags), f"error events {got}"


@cocotb.test()
async def throughput(dut):
    """Eight bags of 40 rows interleaved: beats accepted per cycle at each dimension, no backpressure."""
    await start(dut)
    rng = random.Random(SEED + 4)
    rates = {}
    for dim in (4, 32, 64, 128, 256, 512):
        job = rm.Job(job_slot=0, pool=rm.POOL_SUM, dim=dim)
        job.bags = [rm.random_bag(rng, dim, 40, special_rate=0.0) for _ in range(16 if dim <= 128 else 8)]
        run, _, _, _ = await run_stream(dut, rng, [job], gap_rate=0.0, ready_rate=1.0, err_ready_rate=1.0)
        cycles = run.accepted[-1] - run.accepted[0] + 1
        rates[dim] = len(run.accepted) / cycles
        dut._log.info("dimension %d: %d beats in %d cycles, %.3f beats per cycle", dim, len(run.accepted), cycles,
                      rates[dim])
        await reset(dut)
    # Closing a bag costs one check read and one output read per chunk, 2 per 40 rows here
    floor = 0.85
    slow = {dim: rate for dim, rate in rates.items() if rate < floor}
    assert not slow, f"below {floor} beats per cycle: {slow}"


@cocotb.test()
async def reset_midstream(dut):
    """Reset in the middle of a stream, then a full stream from the first cycle after reset."""
    await start(dut)
    rng = random.Random(SEED + 5)
    jobs = make_jobs(rng, 2, dims=[32, 64], rows=(2, 6))
    set_jobs(dut, jobs)
    order, _ = rm.window_order(jobs, rng)
    run = Run(dut, rng)
    monitor = cocotb.start_soon(run.monitor())
    readies = cocotb.start_soon(run.readies())
    beats = [beat for entry in order for beat in rm.beats_of(entry)]
    for beat in beats[: len(beats) // 2]:
        await run.send(beat)
    monitor.cancel()
    readies.cancel()
    await reset(dut, cycles=1)
    await run_stream(dut, rng, make_jobs(rng, 3, dims=[4, 32, 64], rows=(0, 5)))


# UPDATE entries: gradient bags pooled, row bags copied

W_SPECIALS = [0x7FC00000, 0x80000000, 0x00000000, 0x7F800000, 0xFF800000, 0x00000001, 0x807FFFFF, 0x7F7FFFFF]


def update_job(rng, job_slot, dim, pool, entries, rows=(0, 4), **bag_args):
    job = rm.Job(job_slot=job_slot, pool=pool, dim=dim, queue=rng.randrange(8), tag=rng.getrandbits(16),
                 table_id=rng.randrange(64), update=True)
    row = rng.getrandbits(20)
    for _ in range(entries):
        row += rng.randint(1, 1000)
        job.bags += rm.update_entry(rng, dim, rng.randint(*rows), row, **bag_args)
    return job


def with_specials(rng, job):
    """Put -0, NaN, infinities and subnormals into some lanes of every row bag."""
    for tokens in job.bags[1::2]:
        for lane in rng.sample(range(job.dim), min(job.dim, len(W_SPECIALS))):
            tokens[0].data[lane] = rng.choice(W_SPECIALS)
        tokens[0].momentum = rng.choice(W_SPECIALS + [tokens[0].momentum])


@cocotb.test()
async def copy_bags(dut):
    """Row bags of UPDATE entries at every dimension: the row's bits, momentum and row number leave unchanged."""
    await start(dut)
    rng = random.Random(SEED + 7)
    for pool in (rm.POOL_SUM, rm.POOL_WSUM):
        for dim in (4, 32, 36, 64, 100, 512):
            job = update_job(rng, rng.randrange(NUM_JOB_SLOTS), dim, pool, 10 if dim <= 100 else 4,
                             skip_rate=0.1, oor_rate=0.05)
            with_specials(rng, job)
            await run_stream(dut, rng, [job])
            await reset(dut)


@cocotb.test()
async def copy_bags_among_other_jobs(dut):
    """Row bags between bags of forward jobs in other slots, one to eight bags open, poisoned row bags."""
    await start(dut)
    rng = random.Random(SEED + 8)
    for open_bags in range(1, 9):
        dim = rng.choice([4, 32, 40, 64, 128])
        update = update_job(rng, 1, dim, rng.choice([rm.POOL_SUM, rm.POOL_WSUM]), 12, rows=(0, 3), error_rate=0.05)
        with_specials(rng, update)
        # Row errors on some trained rows, and the early-end marker of W(u) on others
        for tokens in update.bags[1::2]:
            pick = rng.random()
            if pick < 0.15:
                tokens[0].poison_chunk = rng.randrange(rm.chunks(dim))
            elif pick < 0.25:
                tokens[0] = rm.Token("oor", tokens[0].index, row_bag=True, reason=ERR_ABORTED)
        jobs = make_jobs(rng, 3, dims=[4, 32, 64], rows=(0, 4), skip_rate=0.1, error_rate=0.05)
        for job, slot in zip(jobs, (0, 2, 3)):
            job.job_slot = slot
        await run_stream(dut, rng, [update] + jobs, open_bags=open_bags, interleave=True, gap_rate=0.2,
                         ready_rate=0.5)
        await reset(dut)


@cocotb.test()
async def copy_bag_acc_ecc(dut):
    """A double error in a row bag's word gives ACC_ECC with ROW_BAG set, and in a gradient bag with it clear."""
    await start(dut)
    rng = random.Random(SEED + 9)
    job = update_job(rng, 2, 64, rm.POOL_SUM, 8, rows=(2, 4), special_rate=0.0)
    order, _ = rm.window_order([job], random.Random(0))
    targets = {}
    number = 0
    for entry in order:
        beats = rm.beats_of(entry)
        # Every second entry: its row bag's row, or the second row of its gradient bag, which the third reads back
        if entry[0] != "eoj" and entry[0].number % 2 == 0:
            if entry[0].row_bag or entry[1] is entry[0].tokens[1]:
                if entry[0].row_bag == (entry[0].number % 4 == 0):
                    targets[number + rng.randrange(len(beats))] = (True, rng.randrange(0, ACC_CODE_W) & ~1)
        number += len(beats)
    run, bags, _, doubles = await run_stream(
        dut, random.Random(0), [job], injects=targets, gap_rate=0.1, ready_rate=0.7, err_ready_rate=0.3
    )
    assert doubles == 4, f"{doubles} injections"
    assert run.double == doubles, f"ECC double count {run.double}, injected {doubles}"
    got = sorted((e["reason"], e["bag"], e["row_bag"]) for e in run.errors)
    want = sorted((ERR_ACC_ECC, bag.number, int(bag.row_bag)) for bag in bags if bag.ecc_poison)
    assert got == want, f"error events {got}, expected {want}"
    assert {row_bag for _, _, row_bag in got} == {0, 1}


@cocotb.test()
async def copy_bag_cycles(dut):
    """A row bag takes no more cycles than the same one-row bag of a forward max job."""
    await start(dut)
    rng = random.Random(SEED + 10)
    cycles = {}
    for dim in (4, 64, 512):
        job = update_job(rng, 0, dim, rm.POOL_SUM, 16 if dim <= 64 else 6, rows=(1, 1), special_rate=0.0)
        forward = rm.Job(job_slot=0, pool=rm.POOL_MAX, dim=dim)
        for tokens in job.bags:
            forward.bags.append([rm.Token("row", token.index, token.data, token.weight) for token in tokens])
        for name, stream in (("update", job), ("forward", forward)):
            run, _, _, _ = await run_stream(dut, rng, [stream], gap_rate=0.0, ready_rate=1.0, err_ready_rate=1.0)
            cycles[name, dim] = run.accepted[-1] - run.accepted[0] + 1
            await reset(dut)
        dut._log.info("dimension %d: %d cycles with row bags, %d with forward one-row bags", dim,
                      cycles["update", dim], cycles["forward", dim])
    slow = [dim for dim in (4, 64, 512) if cycles["update", dim] > cycles["forward", dim]]
    assert not slow, f"row bags slower at dimensions {slow}: {cycles}"
