"""nh_csr alone: the tokens, outcome and records of UPDATE jobs against a reference built from
the job's lists, with forward jobs beside them."""

import os
import random
import struct

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

STATUS_OK, STATUS_ERROR, STATUS_REJECTED, STATUS_ABORTED = 0, 1, 2, 3
ERR_NONE = 0
ERR_CSR_READ = 6
ERR_OFFSET_ORDER = 9
ERR_OFFSET_RANGE = 10
ERR_ABORTED = 26
ERR_ROWS_BAD = 30
RD_OK, RD_SLVERR = 0, 1
BEAT = 32
SHORT_LEN_MAX = 8
# Bound of the specification on entries open at an early end of an UPDATE
UPDATE_OPEN_MAX = 9
WINDOW_OPEN_MAX = 16


class Memory:
    """Sparse little-endian byte memory with SLVERR ranges."""

    def __init__(self):
        self.bytes = {}
        self.faults = []

    def write(self, addr, data):
        for offset, value in enumerate(data):
            self.bytes[addr + offset] = value

    def words(self, addr, values, size):
        fmt = {4: "<i", 8: "<q"}[size]
        for position, value in enumerate(values):
            self.write(addr + size * position, struct.pack(fmt, value))

    def floats(self, addr, values):
        for position, value in enumerate(values):
            self.write(addr + 4 * position, struct.pack("<I", value))

    def beat(self, addr):
        data = 0
        for offset in range(BEAT):
            data |= self.bytes.get(addr + offset, 0) << (8 * offset)
        return data

    def fault(self, addr):
        return any(start <= addr < end for start, end in self.faults)


class Bench:
    def __init__(self, dut, latency=(2, 30), token_ready=0.9):
        self.dut = dut
        self.mem = Memory()
        self.latency = latency
        self.token_ready = token_ready
        self.rng = random.Random(SEED)
        self.tokens = {slot: [] for slot in range(4)}
        self.records = []
        self.reads = []
        self.cycle = 0
        self.first_token = {}
        self.last_token = {}
        self.inject_done = 0
        self.ecc_single = 0
        self.ecc_double = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
        for name in ("i_ctx_we", "i_dispatch_valid", "i_abort_valid", "i_rd_rsp_valid",
                     "i_token_ready", "i_err_ready", "i_inject_arm", "i_inject_double", "i_inject_bit"):
            getattr(dut, name).value = 0
        dut.i_rd_req_ready.value = 1
        dut.i_end_slot.value = 0
        dut.i_rst_n.value = 0
        await ClockCycles(dut.i_clk, 4)
        dut.i_rst_n.value = 1
        cocotb.start_soon(self.control())
        cocotb.start_soon(self.sink())

    async def control(self):
        """Takes every read at once and answers in order, each after its own latency. Everything
        is driven and sampled at the falling edge."""
        dut = self.dut
        pending = []
        while True:
            await FallingEdge(dut.i_clk)
            self.cycle += 1
            dut.i_rd_rsp_valid.value = 0
            if dut.o_rd_req_valid.value:
                addr = int(dut.o_rd_req_addr.value)
                beats = int(dut.o_rd_req_len.value) + 1
                due = self.cycle + self.rng.randint(*self.latency)
                pending.append((due, addr, beats, int(dut.o_rd_req_tag.value)))
                self.reads.append((addr, beats))
            if pending and pending[0][0] <= self.cycle:
                due, addr, beats, tag = pending[0]
                dut.i_rd_rsp_valid.value = 1
                dut.i_rd_rsp_data.value = self.mem.beat(addr)
                dut.i_rd_rsp_tag.value = tag
                dut.i_rd_rsp_last.value = int(beats == 1)
                dut.i_rd_rsp_err.value = RD_SLVERR if self.mem.fault(addr) else RD_OK
                if beats == 1:
                    pending.pop(0)
                else:
                    pending[0] = (due, addr + BEAT, beats - 1, tag)

    async def sink(self):
        dut = self.dut
        dut.i_err_ready.value = 1
        while True:
            await FallingEdge(dut.i_clk)
            ready = int(self.rng.random() < self.token_ready)
            dut.i_token_ready.value = ready
            if dut.o_token_valid.value and ready:
                token = {name: int(getattr(dut, "o_token_" + name).value)
                         for name in ("job", "bag", "index", "weight", "first", "last", "no_row",
                                      "poison", "reason", "eoj", "row_bag")}
                self.tokens[token["job"]].append(token)
                self.first_token.setdefault(token["job"], self.cycle)
                self.last_token[token["job"]] = self.cycle
            if dut.o_err_valid.value:
                self.records.append((int(dut.o_err_reason.value), int(dut.o_err_index.value)))
            # The register block disarms once the flip is done
            if dut.o_inject_done.value:
                self.inject_done += 1
                dut.i_inject_arm.value = 0
            self.ecc_single += int(dut.o_ecc_single.value)
            self.ecc_double += int(dut.o_ecc_double.value)

    async def run(self, slot, job, abort_after=None):
        """Loads the slot's context, dispatches the job and waits for its end-of-job token."""
        dut = self.dut
        await FallingEdge(dut.i_clk)
        dut.i_ctx_we.value = 1
        dut.i_ctx_slot.value = slot
        for name, value in job.ctx.items():
            getattr(dut, "i_ctx_" + name).value = value
        await FallingEdge(dut.i_clk)
        dut.i_ctx_we.value = 0
        self.tokens[slot] = []
        self.first_token.pop(slot, None)
        dut.i_dispatch_valid.value = 1
        dut.i_dispatch_slot.value = slot
        while not dut.o_dispatch_ready.value:
            await FallingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        start = self.cycle
        dut.i_dispatch_valid.value = 0
        aborted = False
        for _ in range(400000):
            await FallingEdge(dut.i_clk)
            if abort_after is not None and not aborted and self.entry_tokens(slot) >= abort_after:
                dut.i_abort_valid.value = 1
                dut.i_abort_slot.value = slot
                aborted = True
            else:
                dut.i_abort_valid.value = 0
            if self.tokens[slot] and self.tokens[slot][-1]["eoj"]:
                break
        else:
            raise AssertionError("cycle watchdog: no end of job")
        dut.i_abort_valid.value = 0
        dut.i_end_slot.value = slot
        await ClockCycles(dut.i_clk, 2)
        outcome = {name: int(getattr(dut, "o_end_" + name).value)
                   for name in ("status", "reason", "position", "bags")}
        return outcome, self.tokens[slot][:-1], self.cycle - start

    def entry_tokens(self, slot):
        return sum(1 for token in self.tokens[slot] if token["row_bag"])


class UpdateJob:
    """An UPDATE's lists in memory and the tokens of a full run."""

    def __init__(self, bench, base, rows, offsets, contrib, weights=None, idx64=False,
                 last_row=(1 << 32) - 1):
        size = 8 if idx64 else 4
        self.rows, self.offsets, self.contrib, self.weights = rows, offsets, contrib, weights
        mem = bench.mem
        offsets_addr, contrib_addr = base, base + 0x10000 + 8 * size
        weights_addr, rows_addr = base + 0x40000 + 4, base + 0x70000 + 3 * size
        mem.words(offsets_addr, offsets, size)
        mem.words(contrib_addr, contrib, size)
        mem.words(rows_addr, rows, size)
        if weights is not None:
            mem.floats(weights_addr, weights)
        self.ctx = dict(update=1, idx64=int(idx64), wsum=int(weights is not None), delta=0,
                        code_w=0, num_bags=len(rows), offsets_addr=offsets_addr,
                        indices_addr=contrib_addr, weights_addr=weights_addr,
                        bases_addr=rows_addr, last_row=last_row)
        self.addrs = dict(offsets=offsets_addr, contrib=contrib_addr, rows=rows_addr)

    def expected(self):
        tokens = []
        for entry, row in enumerate(self.rows):
            start, end = self.offsets[entry], self.offsets[entry + 1]
            if start == end:
                tokens.append(dict(bag=entry, row_bag=0, no_row=1, first=1, last=1, poison=0))
            for position in range(start, end):
                tokens.append(dict(bag=entry, row_bag=0, no_row=0, poison=0,
                                   index=self.contrib[position] & ((1 << 64) - 1),
                                   weight=self.weights[position] if self.weights else 0,
                                   first=int(position == start), last=int(position == end - 1)))
            tokens.append(dict(bag=entry, row_bag=1, no_row=0, poison=0, index=row, first=1,
                               last=1))
        return tokens


class ForwardJob:
    def __init__(self, bench, base, offsets, indices):
        mem = bench.mem
        mem.words(base, offsets, 4)
        mem.words(base + 0x20000, indices, 4)
        self.offsets, self.indices = offsets, indices
        self.ctx = dict(update=0, idx64=0, wsum=0, delta=0, code_w=0, num_bags=len(offsets) - 1,
                        offsets_addr=base, indices_addr=base + 0x20000, weights_addr=0,
                        bases_addr=0, last_row=(1 << 32) - 1)

    def expected(self):
        tokens = []
        for bag in range(len(self.offsets) - 1):
            start, end = self.offsets[bag], self.offsets[bag + 1]
            if start == end:
                tokens.append(dict(bag=bag, row_bag=0, no_row=1, first=1, last=1, poison=0))
            for position in range(start, end):
                tokens.append(dict(bag=bag, row_bag=0, no_row=0, poison=0,
                                   index=self.indices[position] & ((1 << 64) - 1),
                                   first=int(position == start), last=int(position == end - 1)))
        return tokens


def show(tokens):
    return " ".join(f"{token['bag']}{'w' if token['row_bag'] else 'g'}{'f' if token['first'] else ''}"
                    f"{'l' if token['last'] else ''}{'p' if token['poison'] else ''}"
                    for token in tokens)


def by_bag(tokens):
    bags = {}
    for token in tokens:
        bags.setdefault((token["bag"], token["row_bag"]), []).append(token)
    return bags


def compare(got, want):
    """Open bags interleave their tokens, so each bag's tokens are compared on their own, and the
    bags must close (last tokens) in order."""
    closes = [(token["bag"], token["row_bag"]) for token in got if token["last"]]
    want_closes = [(token["bag"], token["row_bag"]) for token in want if token["last"]]
    assert closes == want_closes, (f"bags closed out of order\ngot  {closes[:40]}\n"
                                   f"want {want_closes[:40]}")
    got_bags, want_bags = by_bag(got), by_bag(want)
    for key, ref_tokens in want_bags.items():
        tokens = got_bags.get(key, [])
        assert len(tokens) == len(ref_tokens), \
            f"bag {key}: {len(tokens)} tokens, {len(ref_tokens)} expected: {show(tokens)}"
        for number, (token, ref) in enumerate(zip(tokens, ref_tokens)):
            for name, value in ref.items():
                assert token[name] == value, \
                    f"bag {key} token {number}: {name} {token[name]:#x}, expected {value:#x}"
    assert len(got) == len(want), f"{len(got)} tokens, {len(want)} expected"


def random_update(bench, rng, base, entries, max_len, idx64=False, wsum=False, grad_rows=64):
    lengths = [rng.choice([0, 1, 1, 1, 2, 3, rng.randint(0, max_len)]) for _ in range(entries)]
    offsets = [0]
    for length in lengths:
        offsets.append(offsets[-1] + length)
    contrib = [rng.randint(-2, grad_rows + 2) for _ in range(offsets[-1])]
    rows = sorted(rng.sample(range(0, 1 << 20), entries))
    weights = [rng.getrandbits(32) for _ in range(offsets[-1])] if wsum else None
    return UpdateJob(bench, base, rows, offsets, contrib, weights, idx64=idx64)


def check_early_end(tokens, entries, reason):
    """Entries 0 to j-1 are whole, j to k-1 end with a poisoned row bag, and k - j <= 9."""
    by_entry = {}
    for token in tokens:
        by_entry.setdefault(token["bag"], []).append(token)
    opened = sorted(by_entry)
    assert opened == list(range(len(opened))), "entries opened out of order"
    closes = [(token["bag"], token["row_bag"]) for token in tokens if token["last"]]
    assert closes == [(entry, row_bag) for entry in opened for row_bag in (0, 1)], \
        f"bags closed out of order, or an entry without both bags: {closes}"
    k = len(opened)
    j = k
    for entry in opened:
        row_tokens = [token for token in by_entry[entry] if token["row_bag"]]
        assert len(row_tokens) == 1, f"entry {entry} has {len(row_tokens)} row bag tokens"
        row = row_tokens[0]
        assert by_entry[entry][-1] is row, f"entry {entry}: row bag is not its last token"
        if row["poison"] and j == k:
            j = entry
        if row["poison"]:
            assert row["no_row"] and row["reason"] == reason, f"entry {entry}: row bag {row}"
    assert k - j <= UPDATE_OPEN_MAX, f"entries {j} to {k - 1} open at the end"
    assert k <= entries
    return j, k


@cocotb.test()
async def test_update_tokens(dut):
    """Full UPDATE runs, int32 and int64, sum and weighted sum, with forward jobs between."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(SEED)
    for number, (idx64, wsum) in enumerate([(False, False), (True, False), (False, True),
                                            (True, True)]):
        job = random_update(bench, rng, 0x100000 * (number + 1), 60, 20, idx64=idx64, wsum=wsum)
        outcome, tokens, _ = await bench.run(number % 4, job)
        compare(tokens, job.expected())
        assert outcome == dict(status=STATUS_OK, reason=ERR_NONE, position=0, bags=60), outcome
        forward = ForwardJob(bench, 0x1000000 + 0x100000 * number, [0, 3, 3, 12, 13],
                             list(range(100, 113)))
        outcome, tokens, _ = await bench.run((number + 1) % 4, forward)
        compare(tokens, forward.expected())
        assert outcome["status"] == STATUS_OK and outcome["bags"] == 4, outcome


@cocotb.test()
async def test_update_rows_checks(dut):
    """First-pass row checks: order, range, the lower position, and the offsets at a tie."""
    bench = Bench(dut)
    await bench.start()
    cases = [
        # rows, offsets, idx64, last row, reason, position
        ([1, 5, 5, 9], [0, 1, 2, 3, 4], False, 100, ERR_ROWS_BAD, 2),
        ([1, 5, 4, 9], [0, 1, 2, 3, 4], True, 100, ERR_ROWS_BAD, 2),
        ([1, 5, 7, 101], [0, 1, 2, 3, 4], False, 100, ERR_ROWS_BAD, 3),
        ([-1, 5, 7, 9], [0, 1, 2, 3, 4], False, 100, ERR_ROWS_BAD, 0),
        ([0, 1 << 33, 7, 9], [0, 1, 2, 3, 4], True, (1 << 32) - 1, ERR_ROWS_BAD, 1),
        # Offsets fail at 3, rows at 2: the rows are lower
        ([1, 5, 5, 9], [0, 1, 2, 1, 4], False, 100, ERR_ROWS_BAD, 2),
        # Both at 2: the offsets win
        ([1, 5, 5, 9], [0, 1, 0, 3, 4], False, 100, ERR_OFFSET_ORDER, 2),
        # Offsets at 1, rows at 3
        ([1, 5, 7, 7], [0, -4, 2, 3, 4], False, 100, ERR_OFFSET_RANGE, 1),
        # Offsets fail at the last position U, rows all good
        ([1, 5, 7, 9], [0, 1, 2, 3, 2], False, 100, ERR_OFFSET_ORDER, 4),
    ]
    # A long list whose bad row sits in a later beat and burst
    rows = list(range(0, 3000, 3))
    rows[700] = rows[699]
    cases.append((rows, list(range(len(rows) + 1)), False, 10000, ERR_ROWS_BAD, 700))
    offsets = list(range(len(rows) + 1))
    rows = list(range(0, 3000, 3))
    offsets[900] = 5
    cases.append((rows, offsets, False, 10000, ERR_OFFSET_ORDER, 900))
    for number, (rows, offsets, idx64, last_row, reason, position) in enumerate(cases):
        contrib = list(range(offsets[-1])) if offsets[-1] > 0 else []
        job = UpdateJob(bench, 0x100000 * (number + 1), rows, offsets,
                        contrib + [0] * 8, idx64=idx64, last_row=last_row)
        reads_before = len(bench.reads)
        outcome, tokens, _ = await bench.run(number % 4, job)
        assert tokens == [], f"case {number}: {len(tokens)} tokens of a rejected job"
        assert outcome == dict(status=STATUS_REJECTED, reason=reason, position=position, bags=0), \
            f"case {number}: {outcome}"
        contrib_reads = [addr for addr, _ in bench.reads[reads_before:]
                         if job.addrs["contrib"] <= addr < job.addrs["contrib"] + 0x10000]
        assert not contrib_reads, f"case {number}: contributions read before the checks passed"
        assert bench.records[-1] == (reason, position), bench.records[-1]


@cocotb.test()
async def test_update_abort(dut):
    """An abort in mid-UPDATE ends on an entry boundary, each open entry with a poisoned row bag."""
    bench = Bench(dut, token_ready=0.5)
    await bench.start()
    rng = random.Random(SEED + 1)
    for number, abort_after in enumerate([0, 1, 5, 17, 40]):
        job = random_update(bench, rng, 0x100000 * (number + 1), 80, 12)
        outcome, tokens, _ = await bench.run(number % 4, job, abort_after=abort_after)
        if outcome["status"] == STATUS_OK:
            compare(tokens, job.expected())
            continue
        assert outcome["status"] == STATUS_ABORTED and outcome["reason"] == ERR_ABORTED, outcome
        j, k = check_early_end(tokens, 80, ERR_ABORTED)
        assert outcome["bags"] == k, f"outcome counts {outcome['bags']} entries, {k} output"
        assert j >= abort_after, f"entry {j} poisoned though {abort_after} had closed"
        compare([token for token in tokens if token["bag"] < j],
                [token for token in job.expected() if token["bag"] < j])
        bench.dut._log.info("abort after %d entries closed: entries %d to %d poisoned",
                            abort_after, j, k - 1)


@cocotb.test()
async def test_update_read_error(dut):
    """A failed contribution read ends the UPDATE early on an entry boundary."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(SEED + 2)
    for number, entries in enumerate([30, 200]):
        job = random_update(bench, rng, 0x100000 * (number + 1), entries, 30)
        fault = job.addrs["contrib"] + 4 * job.offsets[entries // 2] & ~(BEAT - 1)
        bench.mem.faults = [(fault, fault + BEAT)]
        outcome, tokens, _ = await bench.run(number, job)
        bench.mem.faults = []
        assert outcome["status"] == STATUS_REJECTED and outcome["reason"] == ERR_CSR_READ, outcome
        j, k = check_early_end(tokens, entries, ERR_CSR_READ)
        assert outcome["bags"] == k


@cocotb.test()
async def test_update_row_read_error(dut):
    """A failed read of the row list in the second pass ends the UPDATE before the entry opens."""
    bench = Bench(dut, latency=(20, 60))
    await bench.start()
    rng = random.Random(SEED + 3)
    job = random_update(bench, rng, 0x100000, 3000, 3)
    # The fault is armed once the first pass has read the whole list, and lies further on than
    # the second pass can read ahead
    fault = job.addrs["rows"] + 4 * 2000 & ~(BEAT - 1)
    task = cocotb.start_soon(bench.run(0, job))
    while not any(token["row_bag"] for token in bench.tokens[0]):
        await FallingEdge(dut.i_clk)
    bench.mem.faults = [(fault, fault + BEAT)]
    outcome, tokens, _ = await task
    bench.mem.faults = []
    assert outcome["status"] == STATUS_REJECTED and outcome["reason"] == ERR_CSR_READ, outcome
    j, k = check_early_end(tokens, 3000, ERR_CSR_READ)
    position = outcome["position"]
    assert k <= position, f"entry {k - 1} opened past the failed row position {position}"


@cocotb.test()
async def test_update_one_contribution_rate(dut):
    """Entries of one contribution take the short-bag stream: cycles per entry at 200-cycle reads."""
    bench = Bench(dut, latency=(200, 200), token_ready=1.0)
    await bench.start()
    entries = 4096
    contrib = [(entry * 256) // entries for entry in range(entries)]
    job = UpdateJob(bench, 0x100000, list(range(0, 2 * entries, 2)), list(range(entries + 1)),
                    contrib)
    outcome, tokens, cycles = await bench.run(0, job)
    compare(tokens, job.expected())
    assert outcome["status"] == STATUS_OK and outcome["bags"] == entries
    span = bench.last_token[0] - bench.first_token[0]
    dut._log.info("%d entries of one contribution: %d cycles from dispatch, %.2f cycles per entry "
                  "while tokens flow", entries, cycles, span / entries)


@cocotb.test()
async def test_ecc_inject_bit(dut):
    """Read buffer injection uses the low bits of BIT, and a BIT whose low bits lie past the word
    flips nothing."""
    bench = Bench(dut)
    await bench.start()
    # BIT, DOUBLE, corrected words counted. The word is 288 bits, addressed by the low 9 bits of BIT.
    cases = [(31, False, 1), (512 + 31, False, 1), (288, False, 0), (300, False, 0), (1000, False, 0),
             (2047, False, 0), (2046, True, 0), (510, True, 0)]
    for number, (bit, double, singles) in enumerate(cases):
        forward = ForwardJob(bench, 0x100000 * (number + 1), [0, 3, 3, 12, 13], list(range(100, 113)))
        done, single, double_count = bench.inject_done, bench.ecc_single, bench.ecc_double
        await FallingEdge(dut.i_clk)
        dut.i_inject_bit.value = bit
        dut.i_inject_double.value = int(double)
        dut.i_inject_arm.value = 1
        outcome, tokens, _ = await bench.run(number % 4, forward)
        await ClockCycles(dut.i_clk, 8)
        assert bench.inject_done == done + 1, f"BIT {bit}: the armed injection was not used once"
        compare(tokens, forward.expected())
        assert outcome["status"] == STATUS_OK and outcome["bags"] == 4, f"BIT {bit}: {outcome}"
        assert bench.ecc_single - single == singles, f"BIT {bit}: {bench.ecc_single - single} corrected"
        assert bench.ecc_double == double_count, f"BIT {bit}: {bench.ecc_double - double_count} uncorrectable"


@cocotb.test()
async def test_skip_check_after_rejected_update(dut):
    """A job without bags (U = 0 or B = 0) in the slot of an UPDATE rejected in its first pass completes
    OK with no record. The rows fail at 2 in one UPDATE, and the offsets at the last position in another."""
    bench = Bench(dut)
    await bench.start()
    rejected = [([1, 2, 1, 4], [0, 1, 2, 3, 4], ERR_ROWS_BAD, 2),
                ([1, 2, 3, 4], [0, 1, 2, 3, 2], ERR_OFFSET_ORDER, 4)]
    number = 0
    for rows, offsets, reason, position in rejected:
        for follower in ("update", "forward"):
            number += 1
            slot = number % 4
            job = UpdateJob(bench, 0x100000 * number, rows, offsets, list(range(offsets[-1])) + [0] * 8,
                            last_row=100)
            outcome, tokens, _ = await bench.run(slot, job)
            assert outcome == dict(status=STATUS_REJECTED, reason=reason, position=position, bags=0), outcome
            assert not tokens and bench.records[-1] == (reason, position), bench.records[-1]
            records = len(bench.records)
            if follower == "update":
                empty = UpdateJob(bench, 0x100000 * number + 0x80000, [], [0], [0] * 8, last_row=100)
            else:
                empty = ForwardJob(bench, 0x100000 * number + 0x80000, [0], [0])
            outcome, tokens, _ = await bench.run(slot, empty)
            await ClockCycles(dut.i_clk, 20)
            assert outcome == dict(status=STATUS_OK, reason=ERR_NONE, position=0, bags=0), \
                f"{follower} job without bags after {reason}: {outcome}"
            assert not tokens, f"{follower} job without bags gave tokens {show(tokens)}"
            assert len(bench.records) == records, f"records after the empty job: {bench.records[records:]}"
