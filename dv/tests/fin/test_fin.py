"""nh_fin bench: mean scaling, conversion, poison and packing, and training rows, against the specification's model."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

import fin_model as fm
import fp_model
from nh_structs import (
    ERR_ACC_ECC, ERR_INDEX_OOR, ERR_ROB_ECC, ERR_ROW_SLVERR, FIN_JOB, FINAL_BEAT, JOB_CTX, LANES, NUM_JOB_SLOTS, OUT_BEAT, OUT_BF16, OUT_FP16,
    OUT_FP32, POOL_MAX, POOL_MEAN, POOL_SUM, POOL_WSUM, TABLE_DESC, job_ctx, pack_lanes, unpack_lanes,
)

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
FORMATS = (OUT_FP32, OUT_BF16, OUT_FP16)
POOLS = (POOL_SUM, POOL_WSUM, POOL_MEAN, POOL_MAX)


async def start(dut):
    cocotb.start_soon(Clock(dut.i_clk, 2500, unit="ps").start())
    FINAL_BEAT.check_port(dut.i_final)
    OUT_BEAT.check_port(dut.o_out)
    JOB_CTX.check_port(dut.i_job_ctx, NUM_JOB_SLOTS)
    FIN_JOB.check_port(dut.o_job, NUM_JOB_SLOTS)
    await reset(dut)


async def reset(dut):
    dut.i_rst_n.value = 0
    dut.i_final_valid.value = 0
    dut.i_final.value = 0
    dut.i_out_ready.value = 0
    dut.i_job_start_valid.value = 0
    dut.i_job_start_slot.value = 0
    for _ in range(3):
        await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    await FallingEdge(dut.i_clk)


def sum_value(rng):
    pick = rng.random()
    if pick < 0.03:
        return rng.choice([0x7F800000, 0xFF800000, 0x7FC00000, 0x80000000, 0, 1, 3, 0x80000001, 0x7F7FFFFF])
    if pick < 0.15:
        return rng.getrandbits(32) & 0x807FFFFF | (rng.randint(0, 3) << 23)
    if pick < 0.35:
        # FP16's subnormal, normal and overflow range
        return rng.getrandbits(32) & 0x807FFFFF | (rng.randint(98, 145) << 23)
    return rng.getrandbits(32)


def random_count(rng):
    return rng.choice([1, 2, 3, rng.randint(1, 64), rng.randint(1, 65535), 1 << rng.randint(0, 15), 65535])


def make_bag(rng, job, number, poison_rate=0.1, empty_rate=0.1):
    dim = job["dim"]
    has_data = rng.random() >= empty_rate
    count = random_count(rng) if has_data else 0
    values = [sum_value(rng) if has_data else 0 for _ in range(dim)]
    poison = rng.random() < poison_rate
    reason = rng.choice([ERR_INDEX_OOR, ERR_ROB_ECC]) if poison else 0
    index = rng.getrandbits(64) if poison else 0
    return dict(job=job, number=number, values=values, count=count, has_data=int(has_data), poison=int(poison),
                reason=reason, index=index)


def make_row(rng, job, number, poison_rate=0.25):
    """One training row as nh_upd sends it: w' in the lanes, m' beside them, index r unless not written."""
    row = dict(job=job, number=number, values=[sum_value(rng) for _ in range(job["dim"])],
               momentum=sum_value(rng), count=rng.randint(0, 65535), has_data=1, poison=0, reason=0,
               index=rng.getrandbits(31), row_bag=0)
    if rng.random() < poison_rate:
        row.update(poison=1, reason=rng.choice([ERR_INDEX_OOR, ERR_ROW_SLVERR, ERR_ROB_ECC, ERR_ACC_ECC]),
                   index=rng.getrandbits(64), row_bag=rng.randint(0, 1))
    return row


def final_beats(bag):
    job = bag["job"]
    chunks = fm.chunk_lanes(bag["values"])
    extra = dict(row_bag=bag["row_bag"], momentum=bag["momentum"]) if job.get("train") else {}
    beats = []
    for chunk, lanes in enumerate(chunks):
        beats.append(FINAL_BEAT.pack(
            data=lanes + [0] * (LANES - len(lanes)), lane_valid=(1 << len(lanes)) - 1, chunk=chunk,
            last_chunk=int(chunk == len(chunks) - 1), job_slot=job["slot"], bag=bag["number"],
            count=bag["count"], has_data=bag["has_data"], poison=bag["poison"], reason=bag["reason"],
            index=bag["index"], **extra,
        ))
    return beats


def expected_out(bag):
    job = bag["job"]
    if job.get("train"):
        beats = fm.training_row(bag["values"], bag["momentum"], bag["poison"])
        for beat in beats:
            beat.update(job_slot=job["slot"], bag=bag["number"], eoj=0, row=bag["index"] & 0xFFFF_FFFF)
        return beats
    beats = fm.output_row(bag["values"], job["pool"], bag["count"], bag["has_data"], bag["poison"], job["fmt"])
    for beat in beats:
        beat.update(job_slot=job["slot"], bag=bag["number"], eoj=0)
    return beats


class Run:
    def __init__(self, dut, rng, gap_rate, ready_rate):
        self.dut, self.rng, self.gap_rate, self.ready_rate = dut, rng, gap_rate, ready_rate
        self.outs = []
        self.cycle = 0
        self.accepted = []

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.i_clk)
            self.cycle += 1
            if int(dut.o_out_valid.value) and int(dut.i_out_ready.value):
                self.outs.append(OUT_BEAT.unpack(dut.o_out.value.to_unsigned()))
            if int(dut.i_final_valid.value) and int(dut.o_final_ready.value):
                self.accepted.append(self.cycle)

    async def readies(self):
        while True:
            await FallingEdge(self.dut.i_clk)
            self.dut.i_out_ready.value = int(self.rng.random() < self.ready_rate)

    async def send(self, word):
        dut = self.dut
        while self.rng.random() < self.gap_rate:
            dut.i_final_valid.value = 0
            await FallingEdge(dut.i_clk)
        dut.i_final.value = word
        dut.i_final_valid.value = 1
        for _ in range(100000):
            await RisingEdge(dut.i_clk)
            accepted = int(dut.o_final_ready.value)
            await FallingEdge(dut.i_clk)
            if accepted:
                break
        else:
            raise AssertionError("final beat not accepted")
        dut.i_final_valid.value = 0

    async def start_job(self, slot):
        self.dut.i_job_start_slot.value = slot
        self.dut.i_job_start_valid.value = 1
        await FallingEdge(self.dut.i_clk)
        self.dut.i_job_start_valid.value = 0


def describe_beat(beat):
    return {k: (hex(v) if k != "data" else f"{v:#x}"[:40]) for k, v in beat.items()}


def compare(dut, got, want):
    problems = []
    if len(got) != len(want):
        problems.append(f"{len(got)} output beats, expected {len(want)}")
    for number, (g, w) in enumerate(zip(got, want)):
        if w["eoj"]:
            if not g["eoj"] or g["job_slot"] != w["job_slot"]:
                problems.append(f"beat {number}: expected end of job {w['job_slot']}, got {describe_beat(g)}")
            continue
        wrong = [k for k in ("keep", "last", "beat", "job_slot", "bag", "poison", "eoj", "row") if k in w and g[k] != w[k]]
        mask = int.from_bytes(bytes(0xFF if (w["keep"] >> i) & 1 else 0 for i in range(64)), "little")
        if (g["data"] & mask) != w["data"]:
            wrong.append("data")
        if wrong:
            detail = ""
            if "data" in wrong:
                size = 4 if w.get("fmt", OUT_FP32) == OUT_FP32 else 2
                gl = unpack_lanes(g["data"] & mask, 8 * size, 64 // size)
                wl = unpack_lanes(w["data"], 8 * size, 64 // size)
                diffs = [(i, hex(a), hex(b)) for i, (a, b) in enumerate(zip(gl, wl)) if a != b][:4]
                detail = f" lanes {diffs}"
            problems.append(f"beat {number} (bag {w['bag']} beat {w['beat']}): {wrong}{detail} "
                            f"got {describe_beat(g) if 'data' not in wrong else ''}")
    for line in problems[:10]:
        dut._log.error(line)
    assert not problems, f"{len(problems)} output beats differ"


def job_stats(bags):
    stats = dict(bags=0, poisoned=0, first_reason=0, first_bag=0, first_index=0, first_row_bag=0)
    for bag in bags:
        stats["bags"] += 1
        if bag["poison"]:
            if stats["poisoned"] == 0:
                stats.update(first_reason=bag["reason"], first_bag=bag["number"], first_index=bag["index"],
                             first_row_bag=bag.get("row_bag", 0))
            stats["poisoned"] += 1
    return stats


async def run_jobs(dut, rng, jobs, gap_rate=0.1, ready_rate=0.7):
    """Jobs run one after another, each opened with a job start and closed by its end marker."""
    contexts = [0] * NUM_JOB_SLOTS
    run = Run(dut, rng, gap_rate, ready_rate)
    cocotb.start_soon(run.monitor())
    cocotb.start_soon(run.readies())
    want = []
    for job in jobs:
        # A slot's settings change only at its job's start, as at dispatch
        contexts[job["slot"]] = JOB_CTX.pack(tdesc=TABLE_DESC.pack(dim=job["dim"]), pool=job["pool"],
                                             out_fmt=job["fmt"], update=int(job.get("train", 0)))
        dut.i_job_ctx.value = pack_lanes(contexts, JOB_CTX.width)
        await run.start_job(job["slot"])
        for bag in job["bags"]:
            for word in final_beats(bag):
                await run.send(word)
            for beat in expected_out(bag):
                beat["fmt"] = job["fmt"]
                want.append(beat)
        await run.send(FINAL_BEAT.pack(eoj=1, job_slot=job["slot"]))
        want.append(dict(eoj=1, job_slot=job["slot"]))
    for _ in range(200000):
        if len(run.outs) >= len(want):
            break
        await FallingEdge(dut.i_clk)
    for _ in range(40):
        await FallingEdge(dut.i_clk)
    compare(dut, run.outs, want)
    # Each job's counts, read once its end marker has left
    for job in jobs[-NUM_JOB_SLOTS:]:
        got = FIN_JOB.unpack(unpack_lanes(dut.o_job.value.to_unsigned(), FIN_JOB.width, NUM_JOB_SLOTS)[job["slot"]])
        assert got == job_stats(job["bags"]), f"job slot {job['slot']}: counts {got}, expected {job_stats(job['bags'])}"
    return run


def make_training_job(rng, slot, rows, dim=None, **row_args):
    """An UPDATE: pool sum or weighted sum, and an output format that the finisher must ignore."""
    job = dict(slot=slot, dim=dim or rng.randint(4, 512), pool=rng.choice((POOL_SUM, POOL_WSUM)),
               fmt=rng.choice(FORMATS), train=True)
    job["bags"] = [make_row(rng, job, number, **row_args) for number in range(rows)]
    return job


def make_job(rng, slot, bags, dim=None, pool=None, fmt=None, **bag_args):
    job = dict(slot=slot, dim=dim or rng.choice(range(4, 513, 4)), pool=rng.choice(POOLS) if pool is None else pool,
               fmt=rng.choice(FORMATS) if fmt is None else fmt)
    job["bags"] = [make_bag(rng, job, number, **bag_args) for number in range(bags)]
    return job


@cocotb.test()
async def formats_and_pools(dut):
    """Every output format under every pooling mode, at dimensions that end mid-beat and mid-chunk."""
    await start(dut)
    rng = random.Random(SEED)
    jobs = []
    for fmt in FORMATS:
        for pool in POOLS:
            for dim in (4, 16, 20, 32, 44, 64, 100, 512):
                jobs.append(make_job(rng, len(jobs) % NUM_JOB_SLOTS, 3, dim=dim, pool=pool, fmt=fmt))
    await run_jobs(dut, rng, jobs)


@cocotb.test()
async def mean_cases(dut):
    """The specification's mean examples, every power-of-two count, and random counts, through FP32 output."""
    await start(dut)
    rng = random.Random(SEED + 1)
    job = dict(slot=2, dim=32, pool=POOL_MEAN, fmt=OUT_FP32, bags=[])
    directed = [(0x00000001, 2), (0x00000003, 2), (0x47400000, 49152), (0x7F800001, 9), (0xFF800000, 3),
                (0x80000000, 5), (0x00000000, 65535), (0x7F7FFFFF, 1), (0x00800000, 3)]
    for total, count in directed:
        job["bags"].append(dict(job=job, number=len(job["bags"]), values=[total] * 32, count=count, has_data=1,
                                poison=0, reason=0, index=0))
    for shift in range(16):
        values = [sum_value(rng) for _ in range(32)]
        job["bags"].append(dict(job=job, number=len(job["bags"]), values=values, count=1 << shift, has_data=1,
                                poison=0, reason=0, index=0))
    for _ in range(200):
        values = [sum_value(rng) for _ in range(32)]
        job["bags"].append(dict(job=job, number=len(job["bags"]), values=values, count=random_count(rng),
                                has_data=1, poison=0, reason=0, index=0))
    assert fp_model.mean(0x00000001, 2) == 0 and fp_model.mean(0x00000003, 2) == 0x00000002
    await run_jobs(dut, rng, [job], gap_rate=0.0, ready_rate=0.8)


@cocotb.test()
async def random_jobs(dut):
    """Random jobs in every slot with poisoned and empty bags, input gaps and output backpressure."""
    await start(dut)
    rng = random.Random(SEED + 2)
    jobs = [make_job(rng, n % NUM_JOB_SLOTS, rng.randint(0, 12), poison_rate=0.2, empty_rate=0.15)
            for n in range(24)]
    await run_jobs(dut, rng, jobs, gap_rate=0.3, ready_rate=0.5)


@cocotb.test()
async def throughput(dut):
    """Output beats per cycle with the output always ready: one a cycle for every format when not a mean."""
    await start(dut)
    rng = random.Random(SEED + 3)
    for fmt in FORMATS:
        for pool in (POOL_SUM, POOL_MEAN):
            job = make_job(rng, 0, 16, dim=512, pool=pool, fmt=fmt, poison_rate=0.0, empty_rate=0.0)
            run = await run_jobs(dut, rng, [job], gap_rate=0.0, ready_rate=1.0)
            beats = len(run.outs)
            cycles = run.cycle
            accepted = run.accepted[-1] - run.accepted[0] + 1
            dut._log.info("format %d pool %d: %d chunks taken in %d cycles (%.3f a cycle), %d output beats",
                          fmt, pool, len(run.accepted), accepted, len(run.accepted) / accepted, beats)
            per_chunk = 2 if fmt == OUT_FP32 else 1
            # A mean bag's first chunk waits for its reciprocal, 16 chunks a bag here
            floor = (1 / per_chunk) * (16 / (16 + 9) if pool == POOL_MEAN else 0.95)
            assert len(run.accepted) / accepted >= floor, f"format {fmt} pool {pool}: below {floor:.3f} a cycle"
            await reset(dut)


@cocotb.test()
async def reset_midstream(dut):
    """Reset with chunks in flight, then a full run whose first chunk arrives in the first cycle after reset."""
    await start(dut)
    rng = random.Random(SEED + 4)
    job = make_job(rng, 1, 6, dim=256, pool=POOL_MEAN, fmt=OUT_FP32, poison_rate=0.0, empty_rate=0.0)
    dut.i_job_ctx.value = pack_lanes([job_ctx(dim=256, pool=POOL_MEAN)] * NUM_JOB_SLOTS, JOB_CTX.width)
    run = Run(dut, rng, 0.0, 0.5)
    readies = cocotb.start_soon(run.readies())
    for bag in job["bags"][:3]:
        for word in final_beats(bag):
            await run.send(word)
    readies.cancel()
    dut.i_rst_n.value = 0
    dut.i_final_valid.value = 0
    await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    await run_jobs(dut, rng, [make_job(rng, n, rng.randint(1, 5)) for n in range(NUM_JOB_SLOTS)], gap_rate=0.0)


@cocotb.test()
async def training_rows(dut):
    """Training rows at D = 4, 16, 100, 128 and 512: m' at word D, rows not written, counts and first cause."""
    await start(dut)
    rng = random.Random(SEED + 5)
    jobs = []
    for dim in (4, 16, 100, 128, 512, 31, 32, 33, 48):
        jobs.append(make_training_job(rng, len(jobs) % NUM_JOB_SLOTS, 4, dim=dim))
    # Every row not written, then every row written
    jobs.append(make_training_job(rng, 1, 3, dim=128, poison_rate=1.0))
    jobs.append(make_training_job(rng, 2, 3, dim=512, poison_rate=0.0))
    await run_jobs(dut, rng, jobs, gap_rate=0.2, ready_rate=0.6)


@cocotb.test()
async def training_beside_forward(dut):
    """Training and forward jobs in turn in every slot, with a mean job right after a training job."""
    await start(dut)
    rng = random.Random(SEED + 6)
    jobs = []
    for number in range(16):
        slot = number % NUM_JOB_SLOTS
        if number % 2:
            jobs.append(make_training_job(rng, slot, rng.randint(0, 6)))
        else:
            jobs.append(make_job(rng, slot, rng.randint(0, 6), pool=POOL_MEAN if number % 4 == 2 else None,
                                 poison_rate=0.2))
    await run_jobs(dut, rng, jobs, gap_rate=0.3, ready_rate=0.5)
