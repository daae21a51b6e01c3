"""Tests of the whole update unit: training rows against the update step in softfloatpy, with forward beats,
poisoned bags, update buffer errors and stalls on both sides."""

import os
import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

import upd_model as model
from nh_structs import Record, pack_lanes, unpack_lanes

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

LANES = 32
NUM_JOB_SLOTS = 4
RAM_UPD = 9
CODE_W = 1152
# ECC_INJECT uses the low bits of BIT that address the word, and a bit past the word flips nothing
BIT_MASK = (1 << (CODE_W - 1).bit_length()) - 1
ENTRY_SLOTS = 16

ERR_NONE = 0
ERR_INDEX_OOR = 13
ERR_ROW_SLVERR = 15
ERR_ROW_TIMEOUT = 17
ERR_ACC_ECC = 19
ERR_ABORTED = 26

TABLE_DESC = Record("table_desc_t", [("base", 48), ("last_row", 32), ("stride", 16), ("dim", 10), ("fmt", 3)])

JOB_CTX = Record(
    "job_ctx_t",
    [
        ("queue", 3), ("tag", 16), ("table_id", 6), ("tdesc", TABLE_DESC.width), ("pool", 2), ("out_fmt", 2),
        ("dest", 1), ("oor", 1), ("idx64", 1), ("delta", 1), ("code_w", 2), ("num_bags", 16), ("offsets_addr", 48),
        ("indices_addr", 48), ("weights_addr", 48), ("bases_addr", 48), ("out_base", 48), ("out_stride", 32),
        ("cache_ways", 8), ("update", 1), ("grad_addr", 48), ("grad_stride", 16), ("grad_rows", 32), ("lr", 32),
        ("eps", 32),
    ],
)

FINAL_BEAT = Record(
    "final_beat_t",
    [
        ("data", LANES * 32), ("lane_valid", LANES), ("chunk", 4), ("last_chunk", 1), ("job_slot", 2),
        ("bag", 16), ("count", 16), ("has_data", 1), ("poison", 1), ("reason", 5), ("index", 64), ("eoj", 1),
        ("row_bag", 1), ("momentum", 32),
    ],
)

ERR_EVENT = Record(
    "err_event_t",
    [("reason", 5), ("queue", 3), ("job_tag", 16), ("bag", 16), ("table_id", 6), ("index", 64), ("row_bag", 1)],
)

ECC_COUNT = Record("ecc_count_t", [("single", 2), ("double", 2)])

ECC_INJECT = Record("ecc_inject_t", [("arm", 10), ("double", 1), ("bit_pos", 11)])

# Values that stress the update step
EXTREME = [
    0x00000000, 0x80000000, 0x00000001, 0x80000001, 0x007FFFFF, 0x00800000, 0x7F7FFFFF, 0xFF7FFFFF, 0x7F800000,
    0xFF800000, 0x7FC00000, 0xFFC00000, 0x7F800001, 0x3F800000, 0xBF800000, 0x1F800000, 0x5F800000, 0x0D800000,
    0x72000000, 0x0A000000,
]


def mild(rng, low=-8, high=8):
    """A normal FP32 value of moderate size, either sign."""
    return rng.getrandbits(1) << 31 | (127 + rng.randint(low, high)) << 23 | rng.getrandbits(23)


def value(rng, extreme_rate):
    if rng.random() < extreme_rate:
        return rng.choice(EXTREME)
    if rng.random() < 0.1:
        return rng.getrandbits(32)
    return mild(rng)


class Entry:
    """One UPDATE entry as nh_red hands it over: G(u) and then W(u)."""

    def __init__(self, job_slot, bag, grad, row, momentum, row_number, grad_cause=None, row_cause=None):
        self.job_slot = job_slot
        self.bag = bag
        self.grad = grad
        self.row = row
        self.momentum = momentum
        self.row_number = row_number
        self.grad_cause = grad_cause
        self.row_cause = row_cause

    @property
    def dim(self):
        return len(self.grad)

    def beats(self, rng, row_bag):
        chunks = (self.dim + LANES - 1) // LANES
        values = self.row if row_bag else self.grad
        cause = self.row_cause if row_bag else self.grad_cause
        out = []
        for chunk in range(chunks):
            lanes = values[chunk * LANES:(chunk + 1) * LANES]
            valid = len(lanes)
            # Lanes past D hold junk, which the unit must ignore
            lanes = lanes + [rng.getrandbits(32) for _ in range(LANES - valid)]
            if cause is not None:
                lanes = [0] * LANES
            beat = dict(data=lanes, lane_valid=(1 << valid) - 1, chunk=chunk, last_chunk=int(chunk == chunks - 1),
                        job_slot=self.job_slot, bag=self.bag, count=0 if cause else 1,
                        has_data=0 if cause else 1, row_bag=int(row_bag))
            if cause is not None:
                beat.update(poison=1, reason=cause[0], index=cause[1])
            elif row_bag:
                beat.update(index=self.row_number)
            if row_bag:
                beat.update(momentum=self.momentum)
            out.append(beat)
        return out

    def expected(self, lr, eps, ecc_cause=None):
        new_row, new_momentum, _ = model.update_step(self.grad if self.grad_cause is None else [0] * self.dim,
                                                     self.row, self.momentum, lr, eps)
        if self.grad_cause is not None:
            cause = (self.grad_cause[0], self.grad_cause[1], 0)
        elif self.row_cause is not None:
            cause = (self.row_cause[0], self.row_cause[1], 1)
        elif ecc_cause is not None:
            cause = (ERR_ACC_ECC, 0, ecc_cause)
        else:
            cause = None
        chunks = (self.dim + LANES - 1) // LANES
        out = []
        for chunk in range(chunks):
            lanes = new_row[chunk * LANES:(chunk + 1) * LANES]
            beat = dict(lane_valid=(1 << len(lanes)) - 1, chunk=chunk, last_chunk=int(chunk == chunks - 1),
                        job_slot=self.job_slot, bag=self.bag, count=1, has_data=1, eoj=0,
                        poison=int(cause is not None))
            if cause is None:
                beat.update(reason=ERR_NONE, index=self.row_number, row_bag=0, momentum=new_momentum, data=lanes)
            else:
                beat.update(reason=cause[0], index=cause[1], row_bag=cause[2])
            out.append(beat)
        return out


def forward_beats(rng, job_slot, bag, dim):
    chunks = (dim + LANES - 1) // LANES
    return [dict(data=[rng.getrandbits(32) for _ in range(LANES)], lane_valid=rng.getrandbits(32), chunk=chunk,
                 last_chunk=int(chunk == chunks - 1), job_slot=job_slot, bag=bag, count=rng.randint(1, 40),
                 has_data=1, index=rng.getrandbits(64), momentum=rng.getrandbits(32)) for chunk in range(chunks)]


def eoj_beat(job_slot):
    return dict(eoj=1, job_slot=job_slot)


class Bench:
    """Drives nh_upd's input and collects its rows, records and counts."""

    def __init__(self, dut, rng, gap_rate=0.0, ready_rate=1.0, err_ready_rate=1.0):
        self.dut = dut
        self.rng = rng
        self.gap_rate = gap_rate
        self.ready_rate = ready_rate
        self.err_ready_rate = err_ready_rate
        self.outputs = []
        self.errors = []
        self.single = 0
        self.double = 0
        self.cycle = 0
        self.issues = []
        self.inject_done = 0
        self.contexts = [JOB_CTX.pack(tdesc=TABLE_DESC.pack(dim=4)) for _ in range(NUM_JOB_SLOTS)]
        self.tasks = []

    async def start(self):
        dut = self.dut
        FINAL_BEAT.check_port(dut.i_upd_in)
        FINAL_BEAT.check_port(dut.o_upd_out)
        ERR_EVENT.check_port(dut.o_upd_err)
        ECC_INJECT.check_port(dut.i_upd_ecc_inject)
        JOB_CTX.check_port(dut.i_upd_job_ctx, NUM_JOB_SLOTS)
        dut.i_start.value = 0
        dut.i_mode.value = 0
        dut.i_base.value = 0
        dut.i_stride.value = 1
        dut.i_count.value = 0
        dut.i_gaps.value = 0
        dut.i_upd_in_valid.value = 0
        dut.i_upd_in.value = 0
        dut.i_upd_out_ready.value = 0
        dut.i_upd_err_ready.value = 0
        dut.i_upd_ecc_inject.value = 0
        self.write_contexts()
        dut.i_rst_n.value = 0
        for _ in range(3):
            await RisingEdge(dut.o_clk)
        dut.i_rst_n.value = 1
        await RisingEdge(dut.o_clk)
        self.tasks = [cocotb.start_soon(self.monitor()), cocotb.start_soon(self.readies())]

    def stop(self):
        for task in self.tasks:
            task.cancel()

    def write_contexts(self):
        self.dut.i_upd_job_ctx.value = pack_lanes(self.contexts, JOB_CTX.width)

    def set_job(self, job_slot, dim, update=1, lr=0x3F000000, eps=0, queue=0, tag=0, table_id=0):
        self.contexts[job_slot] = JOB_CTX.pack(queue=queue, tag=tag, table_id=table_id,
                                               tdesc=TABLE_DESC.pack(dim=dim, fmt=0), update=update, lr=lr,
                                               eps=eps)
        self.write_contexts()

    # The clock runs inside tb_upd, so a rising edge is seen after the registers have moved. The bench
    # drives right after a rising edge and samples every handshake at the falling edge before the next one.
    async def monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.o_clk)
            self.cycle += 1
            if int(dut.o_upd_out_valid.value) and int(dut.i_upd_out_ready.value):
                self.outputs.append(FINAL_BEAT.unpack(dut.o_upd_out.value.to_unsigned()))
            if int(dut.o_upd_err_valid.value) and int(dut.i_upd_err_ready.value):
                self.errors.append(ERR_EVENT.unpack(dut.o_upd_err.value.to_unsigned()))
            count = ECC_COUNT.unpack(dut.o_upd_ecc_count.value.to_unsigned())
            self.single += count["single"]
            self.double += count["double"]
            if int(dut.o_upd_chain_issue.value):
                self.issues.append(self.cycle)
            if int(dut.o_upd_inject_done.value):
                self.inject_done += 1

    async def readies(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.o_clk)
            dut.i_upd_out_ready.value = int(self.rng.random() < self.ready_rate)
            dut.i_upd_err_ready.value = int(self.rng.random() < self.err_ready_rate)

    async def send(self, beats, limit=20000):
        dut = self.dut
        for beat in beats:
            while self.rng.random() < self.gap_rate:
                dut.i_upd_in_valid.value = 0
                await RisingEdge(dut.o_clk)
            dut.i_upd_in.value = FINAL_BEAT.pack(**beat)
            dut.i_upd_in_valid.value = 1
            waited = 0
            while True:
                await FallingEdge(dut.o_clk)
                accepted = int(dut.o_upd_in_ready.value)
                await RisingEdge(dut.o_clk)
                if accepted:
                    break
                waited += 1
                assert waited < limit, f"input beat not taken for {limit} cycles"
            dut.i_upd_in_valid.value = 0

    async def wait_outputs(self, count, limit=50000):
        start = self.cycle
        while len(self.outputs) < count:
            await RisingEdge(self.dut.o_clk)
            assert self.cycle - start < limit, f"only {len(self.outputs)} of {count} beats came out"
        for _ in range(30):
            await RisingEdge(self.dut.o_clk)
        assert len(self.outputs) == count, f"{len(self.outputs)} beats came out, expected {count}"


def stream(rng, entries, forwards=(), lr=0x3F000000, eps=0, ecc_causes=None):
    """Interleave entries with forward beats; return the input beats and the expected output in order.

    forwards maps a position to a list of forward beats: position 2u + 0 goes ahead of G(u), 2u + 1 between G(u)
    and W(u), and 2U after the last entry.
    """
    inputs = []
    expected = []
    forwards = dict(forwards)
    ecc_causes = ecc_causes or {}
    for number, entry in enumerate(entries):
        for place, row_bag in ((2 * number, False), (2 * number + 1, True)):
            for beat in forwards.get(place, []):
                inputs.append(beat)
                expected.append(beat)
            inputs += entry.beats(rng, row_bag)
        expected += entry.expected(lr, eps, ecc_causes.get(number))
    for beat in forwards.get(2 * len(entries), []):
        inputs.append(beat)
        expected.append(beat)
    return inputs, expected


def compare(dut, got, want, name):
    problems = []
    if len(got) != len(want):
        problems.append(f"{len(got)} beats out, expected {len(want)}")
    for number, (g, w) in enumerate(zip(got, want)):
        if w.get("eoj"):
            if not g["eoj"] or g["job_slot"] != w["job_slot"]:
                problems.append(f"beat {number}: expected end of job {w['job_slot']}, got {g}")
            continue
        wrong = []
        for field in ("lane_valid", "chunk", "last_chunk", "job_slot", "bag", "count", "has_data", "poison",
                      "reason", "index", "eoj", "row_bag"):
            if g[field] != w.get(field, 0):
                wrong.append(f"{field}={g[field]:#x} want {w.get(field, 0):#x}")
        if not w.get("poison"):
            if g["momentum"] != w.get("momentum", 0):
                wrong.append(f"momentum {g['momentum']:#010x} want {w.get('momentum', 0):#010x}")
            lanes = unpack_lanes(g["data"], 32, LANES)
            for lane, bits in enumerate(w["data"]):
                if lanes[lane] != bits:
                    wrong.append(f"lane {lane} {lanes[lane]:#010x} want {bits:#010x}")
                    if len(wrong) > 6:
                        break
        if wrong:
            problems.append(f"beat {number} (slot {w['job_slot']} bag {w.get('bag', 0)} chunk "
                            f"{w.get('chunk', 0)}): " + ", ".join(wrong))
    for line in problems[:12]:
        dut._log.error("%s: %s", name, line)
    assert not problems, f"{name}: {len(problems)} beats differ"


async def run(bench, entries, name, forwards=(), lr=0x3F000000, eps=0, ecc_causes=None):
    inputs, expected = stream(bench.rng, entries, forwards, lr, eps, ecc_causes)
    first = len(bench.outputs)
    await bench.send(inputs)
    await bench.wait_outputs(first + len(expected))
    compare(bench.dut, bench.outputs[first:], expected, name)


def random_entries(rng, job_slot, dim, count, extreme_rate, first_bag=0):
    entries = []
    for number in range(count):
        grad = [value(rng, extreme_rate) for _ in range(dim)]
        row = [value(rng, extreme_rate) for _ in range(dim)]
        momentum = rng.choice([0, mild(rng) & 0x7FFFFFFF, rng.choice(EXTREME)]) if extreme_rate else \
            mild(rng) & 0x7FFFFFFF
        entries.append(Entry(job_slot, first_bag + number, grad, row, momentum, rng.getrandbits(31)))
    return entries


@cocotb.test()
async def unit_every_dim(dut):
    """Whole entries for every D from 4 to 512 in steps of 4, with random and extreme values."""
    rng = random.Random(SEED + 11)
    bench = Bench(dut, rng)
    await bench.start()
    for dim in range(4, 513, 4):
        job_slot = rng.randrange(NUM_JOB_SLOTS)
        lr = mild(rng, -12, 0) & 0x7FFFFFFF
        eps = rng.choice([0, 0x322BCC77, mild(rng, -30, -10) & 0x7FFFFFFF])
        bench.set_job(job_slot, dim, lr=lr, eps=eps)
        entries = random_entries(rng, job_slot, dim, 1, 0.0)
        entries += random_entries(rng, job_slot, dim, 1, 0.02, first_bag=1)
        entries += random_entries(rng, job_slot, dim, 1, 0.3, first_bag=2)
        await run(bench, entries, f"D = {dim}", lr=lr, eps=eps)
    bench.stop()


WORKED = [
    # D, G, w, m, LR, EPS, expected w', expected m'
    (4, [0x3F800000, 0x40000000, 0x40000000, 0x40800000], [0x3F800000] * 4, 0, 0x3F000000, 0,
     [0x3F4CCCCD, 0x3F19999A, 0x3F19999A, 0x3E4CCCCC], 0x40C80000),
    (12, [0x3F800000] * 12, [0x3E800000] * 12, 0x40000000, 0x3DCCCCCD, 0x322BCC77, [0x3E44E11C] * 12,
     0x40400000),
    (4, [0] * 4, [0x3F800000] * 4, 0, 0x3C23D70A, 0, [0x7FC00000] * 4, 0),
    (4, [0] * 4, [0x3F800000] * 4, 0x3F800000, 0x3C23D70A, 0, [0x3F800000] * 4, 0x3F800000),
    (4, [0x7FC00000, 0x3F800000, 0x3F800000, 0x3F800000], [0x3F800000] * 4, 0, 0x3F000000, 0, [0x7FC00000] * 4,
     0x7FC00000),
    (4, [0x3F800000] * 4, [0x7F800000, 0x3F800000, 0x80000000, 0x40400000], 0x3F800000, 0x3F800000, 0,
     [0x7F800000, 0x3E95F61A, 0xBF3504F3, 0x4012BEC3], 0x40000000),
    (4, [0x1C800000] * 4, [0x00800000] * 4, 0, 0x35800000, 0, [0xB5800000] * 4, 0x00000200),
    (4, [0x3F800000] * 4, [0x00080000] * 4, 0, 0x00000200, 0, [0x0007FE00] * 4, 0x3F800000),
]


@cocotb.test()
async def unit_worked_examples(dut):
    """The specification's worked examples of the update step, bit for bit."""
    rng = random.Random(SEED + 12)
    bench = Bench(dut, rng)
    await bench.start()
    for number, (dim, grad, row, momentum, lr, eps, new_row, new_momentum) in enumerate(WORKED):
        want, want_momentum, _ = model.update_step(grad, row, momentum, lr, eps)
        assert want == new_row and want_momentum == new_momentum, f"example {number}: the model disagrees"
        bench.set_job(1, dim, lr=lr, eps=eps)
        entry = Entry(1, number, grad, row, momentum, 100 + number)
        await run(bench, [entry], f"example {number}", lr=lr, eps=eps)
        got = bench.outputs[-1]
        assert unpack_lanes(got["data"], 32, LANES)[:dim] == new_row, f"example {number}: w' differs"
        assert got["momentum"] == new_momentum, f"example {number}: m' differs"
    bench.stop()


@cocotb.test()
async def unit_forward_between_entries(dut):
    """Forward beats and ends of other slots pass in order around and inside training entries."""
    rng = random.Random(SEED + 13)
    bench = Bench(dut, rng, gap_rate=0.1, ready_rate=0.8)
    await bench.start()
    bench.set_job(0, 64, update=0)
    bench.set_job(3, 40, update=0)
    bench.set_job(2, 72, lr=0x3DCCCCCD)
    entries = random_entries(rng, 2, 72, 12, 0.0)
    forwards = {}
    bag = 0
    for place in range(2 * len(entries) + 1):
        if rng.random() < 0.6:
            slot, dim = rng.choice([(0, 64), (3, 40)])
            forwards[place] = forward_beats(rng, slot, bag, dim)
            bag += 1
            if rng.random() < 0.2:
                forwards[place].append(eoj_beat(slot))
    forwards[2 * len(entries)] = forwards.get(2 * len(entries), []) + [eoj_beat(2)]
    await run(bench, entries, "forward between entries", forwards, lr=0x3DCCCCCD)
    bench.stop()


@cocotb.test()
async def unit_poisoned_bags(dut):
    """Poisoned G, poisoned W and a no-row W write no row and carry the first cause."""
    rng = random.Random(SEED + 14)
    bench = Bench(dut, rng, gap_rate=0.2, ready_rate=0.6)
    await bench.start()
    bench.set_job(1, 100)
    entries = random_entries(rng, 1, 100, 8, 0.0)
    entries[1].grad_cause = (ERR_INDEX_OOR, 77)
    entries[2].row_cause = (ERR_ROW_SLVERR, entries[2].row_number)
    entries[3].row_cause = (ERR_ABORTED, 0)
    entries[5].grad_cause = (ERR_ROW_TIMEOUT, 5)
    entries[5].row_cause = (ERR_ROW_SLVERR, 9)
    await run(bench, entries, "poisoned bags")
    rows = [beat for beat in bench.outputs if beat["last_chunk"]]
    assert [beat["poison"] for beat in rows] == [0, 1, 1, 1, 0, 1, 0, 0]
    assert not bench.errors, f"records without an update buffer error: {bench.errors}"
    bench.stop()


async def buffer_error(bench, double, row_word, bit, bag):
    """Arm one flip of the next update buffer write, G's first word or W's, and run the entry through."""
    rng = bench.rng
    dut = bench.dut
    entry = random_entries(rng, 3, 96, 1, 0.0, first_bag=bag)[0]
    flipped = (bit & BIT_MASK) < CODE_W
    inputs, expected = stream(rng, [entry], ecc_causes={0: int(row_word)} if double and flipped else None)
    grad_beats = len(entry.beats(rng, False))
    first = len(bench.outputs)
    done_before = bench.inject_done
    if not row_word:
        dut.i_upd_ecc_inject.value = ECC_INJECT.pack(arm=1 << RAM_UPD, double=int(double), bit_pos=bit)
    await bench.send(inputs[:grad_beats])
    if row_word:
        # A beat reaches the RAM in the cycle after it is taken
        for _ in range(2):
            await RisingEdge(dut.o_clk)
        dut.i_upd_ecc_inject.value = ECC_INJECT.pack(arm=1 << RAM_UPD, double=int(double), bit_pos=bit)
    await bench.send(inputs[grad_beats:])
    while bench.inject_done == done_before:
        await RisingEdge(dut.o_clk)
    dut.i_upd_ecc_inject.value = 0
    await bench.wait_outputs(first + len(expected))
    compare(dut, bench.outputs[first:], expected, f"{'double' if double else 'single'} error bit {bit}")
    return entry


@cocotb.test()
async def unit_buffer_errors(dut):
    """Single errors are corrected and counted; a double error is counted, recorded once and writes no row."""
    rng = random.Random(SEED + 15)
    bench = Bench(dut, rng, ready_rate=0.9)
    await bench.start()
    bench.set_job(3, 96, queue=5, tag=0x1234, table_id=17)
    for number, (row_word, bit) in enumerate([(False, 0), (True, 700), (False, 1100), (True, 1151)]):
        await buffer_error(bench, False, row_word, bit, number)
    assert bench.single == 4 and bench.double == 0, f"singles {bench.single}, doubles {bench.double}"
    assert not bench.errors, f"records for single errors: {bench.errors}"
    for number, (row_word, bit) in enumerate([(False, 5), (True, 300)]):
        await buffer_error(bench, True, row_word, bit, 4 + number)
        assert bench.double == number + 1, f"doubles {bench.double}"
        assert len(bench.errors) == number + 1, f"{len(bench.errors)} records"
        record = bench.errors[-1]
        want = dict(reason=ERR_ACC_ECC, queue=5, job_tag=0x1234, bag=4 + number, table_id=17, index=0,
                    row_bag=int(row_word))
        assert record == want, f"record {record}, expected {want}"
    bench.stop()


@cocotb.test()
async def unit_buffer_bit_past_word(dut):
    """A BIT past the buffer word, single or double, in G's word or W's, flips nothing and counts nothing."""
    rng = random.Random(SEED + 19)
    bench = Bench(dut, rng, ready_rate=0.9)
    await bench.start()
    bench.set_job(3, 96, queue=5, tag=0x1234, table_id=17)
    cases = [(False, False, CODE_W), (True, True, CODE_W + 40), (False, True, 2047), (True, False, 2046)]
    for number, (double, row_word, bit) in enumerate(cases):
        await buffer_error(bench, double, row_word, bit, number)
    assert bench.inject_done == len(cases), f"{bench.inject_done} injections used"
    assert bench.single == 0 and bench.double == 0, f"singles {bench.single}, doubles {bench.double}"
    assert not bench.errors, f"records: {bench.errors}"
    bench.stop()


@cocotb.test()
async def unit_buffer_errors_in_one_entry(dut):
    """Bad words in two chunks give two records; bad G and W words of one chunk give G's record only."""
    rng = random.Random(SEED + 18)
    bench = Bench(dut, rng)
    await bench.start()
    bench.set_job(0, 64, queue=2, tag=7, table_id=3)
    for number, (first, second) in enumerate([(0, 1), (0, 2)]):
        entry = random_entries(rng, 0, 64, 1, 0.0, first_bag=number)[0]
        inputs, expected = stream(rng, [entry], ecc_causes={0: 0})
        records = len(bench.errors)
        outputs = len(bench.outputs)
        # Arm before beat 'first' and again before beat 'second' (G is beats 0 and 1, W beats 2 and 3)
        for beat, send_from, send_to in ((first, 0, second), (second, second, len(inputs))):
            dut.i_upd_ecc_inject.value = ECC_INJECT.pack(arm=1 << RAM_UPD, double=1, bit_pos=64 * beat + 3)
            done = bench.inject_done
            await bench.send(inputs[send_from:send_to])
            while bench.inject_done == done:
                await RisingEdge(dut.o_clk)
            dut.i_upd_ecc_inject.value = 0
            for _ in range(2):
                await RisingEdge(dut.o_clk)
        await bench.wait_outputs(outputs + len(expected))
        compare(dut, bench.outputs[outputs:], expected, f"two bad words {first} and {second}")
        new = bench.errors[records:]
        want_rows = [0, 0] if second == 1 else [0]
        assert [record["row_bag"] for record in new] == want_rows, f"records {new}"
    assert bench.double == 4, f"doubles {bench.double}"
    bench.stop()


@cocotb.test()
async def unit_chain_rate(dut):
    """Back-to-back entries of D = 4: the scalar chain takes one entry every two cycles."""
    rng = random.Random(SEED + 16)
    bench = Bench(dut, rng)
    await bench.start()
    bench.set_job(0, 4)
    entries = random_entries(rng, 0, 4, 64, 0.0)
    inputs, expected = stream(rng, entries)
    await bench.send(inputs)
    await bench.wait_outputs(len(expected))
    compare(dut, bench.outputs, expected, "rate")
    gaps = [later - earlier for earlier, later in zip(bench.issues, bench.issues[1:])]
    burst = gaps[:ENTRY_SLOTS - 1]
    span = bench.issues[-1] - bench.issues[0]
    dut._log.info("scalar chain: first %d entries issued at intervals %s; %d entries over %d cycles overall",
                  len(burst) + 1, sorted(set(burst)), len(bench.issues), span)
    assert len(bench.issues) == len(entries)
    assert burst and all(gap == 2 for gap in burst), f"chain intervals {burst}"
    bench.stop()


@cocotb.test()
async def unit_random_stalls(dut):
    """Random gaps on the input and random readies on the row and record outputs, several D."""
    rng = random.Random(SEED + 17)
    bench = Bench(dut, rng, gap_rate=0.3, ready_rate=0.5, err_ready_rate=0.3)
    await bench.start()
    for dim in (4, 36, 256, 512):
        bench.set_job(2, dim)
        bench.set_job(1, 16, update=0)
        entries = random_entries(rng, 2, dim, 6, 0.05)
        forwards = {place: forward_beats(rng, 1, place, 16) for place in range(13) if rng.random() < 0.3}
        await run(bench, entries, f"stalls D = {dim}", forwards)
    bench.stop()
