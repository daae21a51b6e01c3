"""nh_regs_tdesc tests: commits, lookups, SECDED errors, lookups that meet a commit of their table and bad marks."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from nh_structs import Record
from test_regs import REGS_INPUTS, idle_inputs

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

NUM_TABLES = 64
ERR_NONE = 0
ERR_TABLE_INVALID = 4
ERR_TABLE_ECC = 5
ERR_TABLE_BAD = 31
FMT_FP32, FMT_FP16, FMT_BF16, FMT_INT8, FMT_INT4, FMT_FP8_E4M3, FMT_FP8_E5M2 = range(7)

TABLE_DESC = Record("table_desc_t", [("base", 48), ("last_row", 32), ("stride", 16), ("dim", 10), ("fmt", 3)])
TDESC_RSP = Record("tdesc_rsp_t", [("desc", TABLE_DESC.width), ("ok", 1), ("reason", 5), ("end_at_limit", 1)])
ECC_COUNT = Record("ecc_count_t", [("single", 2), ("double", 2)])


def good_desc(rng):
    """A descriptor that passes every commit check: STRIDE 4 KiB holds any row."""
    return dict(base=rng.randrange(0, 1 << 40) & ~63, last_row=rng.randrange(1, 1 << 16), stride=4096,
                dim=4 * rng.randint(1, 128), fmt=rng.randrange(FMT_FP8_E5M2 + 1))


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.single = 0
        self.double = 0
        self.responses = []
        self.commit_cycles = []
        self.fire_cycles = []
        self.pulses = []

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.i_clk)
            self.cycle += 1
            count = ECC_COUNT.unpack(dut.o_ecc_count.value.to_unsigned())
            self.single += count["single"]
            self.double += count["double"]
            if int(dut.o_rsp_valid.value):
                self.responses.append(TDESC_RSP.unpack(dut.o_rsp.value.to_unsigned()))
            if int(dut.i_commit_valid.value):
                self.commit_cycles.append(self.cycle)
            if int(dut.i_req_valid.value) and int(dut.o_req_ready.value):
                self.fire_cycles.append(self.cycle)
            if int(dut.o_commit_pulse.value):
                self.pulses.append((self.cycle, dut.o_commit_pulse_table.value.to_unsigned()))

    async def reset(self):
        dut = self.dut
        dut.i_rst_n.value = 0
        dut.i_commit_valid.value = 0
        dut.i_commit_disable.value = 0
        dut.i_commit_table.value = 0
        dut.i_commit_desc.value = 0
        dut.i_req_valid.value = 0
        dut.i_req_table.value = 0
        dut.i_bad_valid.value = 0
        dut.i_bad_table.value = 0
        dut.i_inject_arm.value = 0
        dut.i_inject_double.value = 0
        dut.i_inject_bit.value = 0
        idle_inputs(dut, REGS_INPUTS)
        for _ in range(3):
            await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        await FallingEdge(dut.i_clk)

    async def commit(self, table, desc, disable=False, inject=None):
        """Commit one descriptor, optionally with one flipped bit (or two), and return the commit's verdict."""
        dut = self.dut
        if inject is not None:
            double, bit = inject
            dut.i_inject_arm.value = 1
            dut.i_inject_double.value = int(double)
            dut.i_inject_bit.value = bit
        dut.i_commit_desc.value = TABLE_DESC.pack(**desc)
        dut.i_commit_table.value = table
        dut.i_commit_disable.value = int(disable)
        dut.i_commit_valid.value = 1
        await FallingEdge(dut.i_clk)
        dut.i_commit_valid.value = 0
        for _ in range(10):
            await RisingEdge(dut.i_clk)
            done = int(dut.o_commit_done.value)
            ok = int(dut.o_commit_ok.value)
            await FallingEdge(dut.i_clk)
            if done:
                dut.i_inject_arm.value = 0
                return ok
        raise AssertionError(f"commit of table {table} did not finish in 10 cycles")

    async def lookup(self, table):
        """Look one table up and return its response and the cycle the request was taken."""
        dut = self.dut
        before = len(self.responses)
        dut.i_req_table.value = table
        dut.i_req_valid.value = 1
        while True:
            await RisingEdge(dut.i_clk)
            taken = int(dut.o_req_ready.value)
            await FallingEdge(dut.i_clk)
            if taken:
                break
        dut.i_req_valid.value = 0
        for _ in range(5):
            await FallingEdge(dut.i_clk)
        assert len(self.responses) == before + 1, f"lookup of table {table}: {len(self.responses) - before} answers"
        return self.responses[-1], self.fire_cycles[-1]

    def valid(self, table):
        return (self.dut.o_valid_bits.value.to_unsigned() >> table) & 1

    def bad(self, table):
        return (self.dut.o_bad_bits.value.to_unsigned() >> table) & 1

    async def mark(self, table):
        """Mark one table bad, as nh_qmgr does after a failed row write."""
        dut = self.dut
        dut.i_bad_table.value = table
        dut.i_bad_valid.value = 1
        await FallingEdge(dut.i_clk)
        dut.i_bad_valid.value = 0
        await FallingEdge(dut.i_clk)


async def start(dut):
    cocotb.start_soon(Clock(dut.i_clk, 2500, unit="ps").start())
    TABLE_DESC.check_port(dut.i_commit_desc)
    TDESC_RSP.check_port(dut.o_rsp)
    bench = Bench(dut)
    await bench.reset()
    cocotb.start_soon(bench.monitor())
    return bench


def expect_desc(rsp, desc, table):
    got = TABLE_DESC.unpack(rsp["desc"])
    assert rsp["ok"] == 1 and rsp["reason"] == ERR_NONE, f"table {table}: {rsp}"
    assert got == desc, f"table {table}: descriptor {got}, committed {desc}"


@cocotb.test()
async def commits_and_lookups(dut):
    """Good, bad and disabling commits, and lookups of written and unwritten tables."""
    bench = await start(dut)
    rng = random.Random(SEED)
    tables = rng.sample(range(NUM_TABLES), 12)
    held = {}
    for table in tables[:8]:
        held[table] = good_desc(rng)
        assert await bench.commit(table, held[table]) == 1, f"good descriptor of table {table} refused"
    for table in tables[:8]:
        expect_desc((await bench.lookup(table))[0], held[table], table)
    # One rule broken at a time
    bad = [dict(held[tables[0]], fmt=FMT_FP8_E5M2 + 1), dict(held[tables[1]], dim=6), dict(held[tables[2]], dim=516),
           dict(held[tables[3]], base=held[tables[3]]["base"] | 2), dict(held[tables[4]], stride=6),
           dict(held[tables[5]], fmt=FMT_FP32, dim=512, stride=1024),
           dict(held[tables[6]], base=(1 << 48) - 4096, last_row=1, stride=4096, fmt=FMT_FP32, dim=4)]
    for table, desc in zip(tables[:7], bad):
        assert await bench.commit(table, desc) == 0, f"table {table}: bad descriptor {desc} accepted"
        assert bench.valid(table) == 0
        rsp, _ = await bench.lookup(table)
        assert rsp["ok"] == 0 and rsp["reason"] == ERR_TABLE_INVALID, f"table {table}: {rsp}"
    # The last row may end exactly at 2^48
    edge = dict(base=(1 << 48) - 6144, last_row=1, stride=4096, fmt=FMT_FP32, dim=512)
    assert await bench.commit(tables[6], edge) == 1, "a table ending at 2^48 refused"
    assert await bench.commit(tables[7], held[tables[7]], disable=True) == 0
    assert bench.valid(tables[7]) == 0
    for table in tables[8:]:
        rsp, _ = await bench.lookup(table)
        assert rsp["ok"] == 0 and rsp["reason"] == ERR_TABLE_INVALID, f"unwritten table {table}: {rsp}"
    assert bench.single == 0 and bench.double == 0, f"ECC counts {bench.single}, {bench.double} without errors"


@cocotb.test()
async def ecc_counts(dut):
    """A single error counts on every lookup until the next commit, a double error once, then TABLE_INVALID."""
    bench = await start(dut)
    rng = random.Random(SEED + 1)
    table = 17
    desc = good_desc(rng)
    assert await bench.commit(table, desc, inject=(False, 2 * rng.randrange(14)))
    for lookups in range(1, 4):
        expect_desc((await bench.lookup(table))[0], desc, table)
        assert bench.single == lookups, f"{bench.single} single counts after {lookups} lookups"
    assert await bench.commit(table, desc)
    expect_desc((await bench.lookup(table))[0], desc, table)
    assert bench.single == 3, "a single error counted after the commit rewrote the word"

    assert await bench.commit(table, desc, inject=(True, 2 * rng.randrange(14)))
    rsp, _ = await bench.lookup(table)
    assert rsp["ok"] == 0 and rsp["reason"] == ERR_TABLE_ECC, f"double error: {rsp}"
    assert bench.double == 1 and bench.valid(table) == 0
    for _ in range(2):
        rsp, _ = await bench.lookup(table)
        assert rsp["ok"] == 0 and rsp["reason"] == ERR_TABLE_INVALID, f"after the double error: {rsp}"
    assert bench.double == 1, f"{bench.double} double counts for one word"
    assert await bench.commit(table, desc)
    expect_desc((await bench.lookup(table))[0], desc, table)


@cocotb.test()
async def lookup_meets_commit(dut):
    """A lookup of a word with a double error asked for from 3 cycles before a clean commit of its table to 8 after.

    No lookup is taken while the commit runs. A lookup taken up to the commit's own cycle gets the old word
    (TABLE_ECC) and one taken after gets the new descriptor, and the commit's valid bit holds either way, also
    when the old word's double error is decoded the cycle before the commit writes. The commit pulse comes in
    the cycle after the commit is taken, ahead of every lookup that sees the new descriptor.
    """
    bench = await start(dut)
    rng = random.Random(SEED + 2)
    table = 40
    seen = {}
    for gap in range(-3, 9):
        old = good_desc(rng)
        new = good_desc(rng)
        assert await bench.commit(table, old, inject=(True, 2 * rng.randrange(14)))
        double_before = bench.double
        commits_before = len(bench.commit_cycles)
        if gap < 0:
            look = cocotb.start_soon(bench.lookup(table))
            for _ in range(-gap):
                await FallingEdge(dut.i_clk)
            assert await bench.commit(table, new) == 1
        else:
            commit = cocotb.start_soon(bench.commit(table, new))
            for _ in range(gap):
                await FallingEdge(dut.i_clk)
            look = cocotb.start_soon(bench.lookup(table))
            assert await commit == 1
        rsp, fire = await look
        for _ in range(4):
            await FallingEdge(dut.i_clk)
        distance = fire - bench.commit_cycles[commits_before]
        pulse_cycle, pulse_table = bench.pulses[-1]
        assert pulse_cycle == bench.commit_cycles[commits_before] + 1 and pulse_table == table, \
            f"commit pulse {bench.pulses[-1]} for a commit of table {table} in cycle {bench.commit_cycles[-1]}"
        assert not 1 <= distance <= 3, f"lookup taken {distance} cycles into a commit"
        assert (distance <= 0) == (fire < pulse_cycle), f"distance {distance}: lookup on the wrong side of the pulse"
        if rsp["ok"]:
            expect_desc(rsp, new, table)
            outcome = "new"
            assert bench.double == double_before, f"distance {distance}: the new descriptor counted a double error"
        else:
            assert rsp["reason"] == ERR_TABLE_ECC, f"distance {distance}: {rsp}"
            outcome = "old"
            assert bench.double == double_before + 1, f"distance {distance}: {bench.double - double_before} counts"
        assert bench.valid(table) == 1, f"distance {distance} ({outcome}): the commit's valid bit was cleared"
        expect_desc((await bench.lookup(table))[0], new, table)
        seen[distance] = outcome
    dut._log.info("outcome by cycles from the commit to the lookup: %s", seen)
    # A lookup in the commit's own cycle decodes the old word's double error the cycle before the write, and
    # the first lookup after the commit is taken the cycle after the write
    assert all((outcome == "old") == (distance <= 0) for distance, outcome in seen.items()), f"outcomes {seen}"
    assert seen.get(0) == "old", f"no lookup in the cycle of the commit: {seen}"
    assert seen.get(4) == "new", f"no lookup taken right after the commit: {seen}"
    assert len(bench.pulses) == len(bench.commit_cycles), \
        f"{len(bench.pulses)} pulses for {len(bench.commit_cycles)} commits"


def fp32_desc(rng):
    """A trained table: FP32 rows with room for the momentum word after each."""
    dim = 4 * rng.randint(1, 128)
    return dict(base=rng.randrange(0, 1 << 40) & ~63, last_row=rng.randrange(1, 1 << 16), stride=4 * dim + 64,
                dim=dim, fmt=FMT_FP32)


async def expect_bad(bench, table, reason=ERR_TABLE_BAD):
    rsp, _ = await bench.lookup(table)
    assert rsp["ok"] == 0 and rsp["reason"] == reason, f"table {table}: {rsp}, expected reason {reason}"


@cocotb.test()
async def bad_marks(dut):
    """A mark answers TABLE_BAD after TABLE_INVALID and TABLE_ECC, and every kind of commit of the table clears it.

    The mark of one table leaves the others alone. A mark that arrives in the cycle in which a commit of its
    table writes stays, since the failed write behind it may land after the commit.
    """
    bench = await start(dut)
    rng = random.Random(SEED + 3)
    table, other = rng.sample(range(NUM_TABLES), 2)
    desc = fp32_desc(rng)
    for name in (table, other):
        assert await bench.commit(name, desc) == 1

    await bench.mark(table)
    assert bench.bad(table) == 1 and bench.bad(other) == 0
    assert dut.o_bad_bits.value.to_unsigned() == 1 << table
    await expect_bad(bench, table)
    expect_desc((await bench.lookup(other))[0], desc, other)

    # A valid commit clears the mark
    assert await bench.commit(table, desc) == 1
    assert bench.bad(table) == 0
    expect_desc((await bench.lookup(table))[0], desc, table)

    # An invalid commit clears it, and the lookup answers TABLE_INVALID first
    await bench.mark(table)
    await expect_bad(bench, table)
    assert await bench.commit(table, dict(desc, dim=6)) == 0
    assert bench.bad(table) == 0
    await expect_bad(bench, table, ERR_TABLE_INVALID)
    await bench.mark(table)
    await expect_bad(bench, table, ERR_TABLE_INVALID)

    # A DISABLE commit clears it
    assert await bench.commit(table, desc, disable=True) == 0
    assert bench.bad(table) == 0
    await expect_bad(bench, table, ERR_TABLE_INVALID)

    # A double error of a marked table answers TABLE_ECC
    assert await bench.commit(table, desc, inject=(True, 2 * rng.randrange(14)))
    await bench.mark(table)
    await expect_bad(bench, table, ERR_TABLE_ECC)
    await expect_bad(bench, table, ERR_TABLE_INVALID)
    assert bench.bad(table) == 1
    assert await bench.commit(table, desc) == 1
    assert bench.bad(table) == 0

    # A mark in the commit's write cycle wins
    commit = cocotb.start_soon(bench.commit(table, desc))
    for _ in range(10):
        await FallingEdge(dut.i_clk)
        if int(dut.o_commit_done.value):
            break
    assert int(dut.o_commit_done.value) == 1, "the commit did not reach its write cycle"
    dut.i_bad_table.value = table
    dut.i_bad_valid.value = 1
    await FallingEdge(dut.i_clk)
    dut.i_bad_valid.value = 0
    assert await commit == 1
    assert bench.bad(table) == 1 and bench.valid(table) == 1
    await expect_bad(bench, table)
    expect_desc((await bench.lookup(other))[0], desc, other)


@cocotb.test()
async def end_at_limit(dut):
    """The lookup flags a table whose last row ends exactly at 2^48, where no momentum word fits after it."""
    bench = await start(dut)
    rng = random.Random(SEED + 4)
    table = rng.randrange(NUM_TABLES)
    top = dict(base=(1 << 48) - 6144, last_row=1, stride=4096, fmt=FMT_FP32, dim=512)
    below = dict(top, base=top["base"] - 4)
    for desc, flag in ((top, 1), (below, 0), (top, 1)):
        assert await bench.commit(table, desc) == 1
        rsp, _ = await bench.lookup(table)
        expect_desc(rsp, desc, table)
        assert rsp["end_at_limit"] == flag, f"{desc}: end_at_limit {rsp['end_at_limit']}"
    # Another table committed in between keeps its own flag
    assert await bench.commit(table ^ 1, fp32_desc(rng)) == 1
    assert (await bench.lookup(table ^ 1))[0]["end_at_limit"] == 0
    assert (await bench.lookup(table))[0]["end_at_limit"] == 1
