"""Top-level tests of nh_top against the reference model."""

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from nh_model import (CompletionRecord, EarlyEnd, ErrorRecord, Fmt, JobDesc, OutFmt, Pool, Ram, Reason, Status,
                      TableDesc, sectors)
from nhtb import perf, regs
from nhtb.env import Env
from nhtb.resources import check_idle_resources
from nhtb.scoreboard import Scoreboard

ALL_ONES_64 = (1 << 64) - 1


# Helpers

def random_bags(rng, count, rows, longest=8, empty=0.1):
    return [[] if rng.random() < empty else [rng.randrange(rows) for _ in range(rng.randint(1, longest))]
            for _ in range(count)]


async def fp32_tables(env, dims, rows=64):
    """One FP32 table per dimension, at unaligned bases and strides; returns their numbers."""
    numbers = []
    for number, dim in enumerate(dims):
        stride = 4 * dim + env.rng.choice([0, 4, 12, 64])
        await env.write_table(number, env.new_table(rows, dim, Fmt.FP32, stride=stride))
        numbers.append(number)
    return numbers


async def setup_queues(env, queues=range(8), weights=None, log2_entries=6):
    for queue in queues:
        await env.setup_queue(queue, log2_entries, weight=weights[queue] if weights else 1)


async def expect_all_ways(env, queue):
    """The measured shapes are defined with every cache way open to the queue."""
    ways = await env.qread(queue, regs.CACHE_WAYS)
    if ways != regs.CACHE_WAYS_ALL:
        env.fail(f"queue {queue} has CACHE_WAYS {ways:#x}, not {regs.CACHE_WAYS_ALL:#x}")


def tag_counter(start=0x100):
    value = start
    while True:
        value = (value + 1) & 0xFFFF
        yield value


# Core tests

@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_random_initial_state(dut):
    """First test of the run, so the engine starts from Verilator's random state: no spurious records."""
    env = await Env.create(dut, seed=2, max_cycles=40_000)
    for address, value in regs.RESET_VALUES.items():
        got = await env.read(address)
        if got != value:
            env.fail(f"register {address:#06x} reads {got:#x} after the first reset, expected {value:#x}")
    await setup_queues(env, range(2))
    tables = await fp32_tables(env, [16, 64])
    tags = tag_counter()
    for queue in range(2):
        for table in tables:
            desc = env.make_job(table, random_bags(env.rng, 4, 64), next(tags), dest=queue)
            await env.submit(queue, desc)
    await env.finish()
    if env.records or any(env.counters):
        env.fail(f"error records or counts after a clean run: {env.records}, {env.counters}")


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_registers(dut):
    """Reset values, unmapped addresses, limits and reserved bits."""
    env = await Env.create(dut, seed=1, max_cycles=20_000)
    for address, value in regs.RESET_VALUES.items():
        got = await env.read(address)
        if got != value:
            env.fail(f"register {address:#06x} reads {got:#x} after reset, expected {value:#x}")
    for queue in range(8):
        for offset, value in regs.QUEUE_RESET_VALUES.items():
            got = await env.qread(queue, offset)
            if got != value:
                env.fail(f"queue {queue} register {offset:#04x} reads {got:#x} after reset, expected {value:#x}")

    # Unmapped addresses answer SLVERR and writes to them change nothing
    for address in (0x000C, 0x0028, 0x0068, 0x00A0, 0x01D0, 0x0FFC, 0x1200, 0x1FFC, 0xFFFC):
        await env.read(address, expect_resp=2)
        await env.write(address, 0xFFFFFFFF, expect_resp=2)
    await env.read(regs.ID)

    # Watchdog limits hold 20 bits, and a limit below 64 is stored as 64
    await env.write(regs.WDOG_RD0, 10)
    await env.write(regs.WDOG_RD1, 0xFFFFFFFF)
    if await env.read(regs.WDOG_RD0) != 64 or await env.read(regs.WDOG_RD1) != 0xFFFFF:
        env.fail("WDOG_RD0 or WDOG_RD1 does not read 64 after 10 and 0xFFFFF after all ones")

    # Reserved bits read as zero
    await env.write(regs.TD_BASE_HI, 0xFFFFFFFF)
    await env.write(regs.TD_CFG, 0xFFFFFFFF)
    await env.qwrite(3, regs.WEIGHT, 0xFFFFFFFF)
    await env.qwrite(3, regs.RING_SIZE, 0xFFFFFFFF)
    got = (await env.read(regs.TD_BASE_HI), await env.read(regs.TD_CFG), await env.qread(3, regs.WEIGHT),
           await env.qread(3, regs.RING_SIZE))
    if got != (0xFFFF, 0x73FFFFFF, 0xFF, 0x1F):
        env.fail(f"reserved bits do not read as zero: {[hex(v) for v in got]}")
    if await env.read(regs.IRQ_SUMMARY) or int(dut.irq.value):
        env.fail("an interrupt is raised after reset")
    await env.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_fp32_sum_all_queues(dut):
    """Random FP32 sum jobs on all eight queues with different weights, both destinations, backpressure."""
    env = await Env.create(dut, seed=3, max_cycles=400_000, backpressure=0.2)
    env.hbm.set_latency(10, 150)
    await setup_queues(env, weights=[1, 2, 3, 4, 8, 1, 0, 255])
    tables = await fp32_tables(env, [4, 28, 64, 200, 512], rows=40)
    tags = tag_counter()
    for round_number in range(3):
        for queue in range(8):
            for _ in range(2):
                table = env.rng.choice(tables)
                desc = env.make_job(table, random_bags(env.rng, env.rng.randint(1, 6), 40, longest=6, empty=0.15),
                                    next(tags), dest=env.rng.getrandbits(1), idx64=env.rng.getrandbits(1))
                await env.submit(queue, desc)
        await env.check()
    await env.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_empty_bags_and_zero_bag_jobs(dut):
    """Zero-bag jobs output nothing and complete OK; empty bags give +0 rows."""
    env = await Env.create(dut, seed=4, max_cycles=60_000)
    await setup_queues(env, range(2))
    tables = await fp32_tables(env, [8, 36])
    tags = tag_counter()
    for dest in (0, 1):
        for table in tables:
            await env.submit(dest, env.make_job(table, [], next(tags), dest=dest))
            await env.submit(dest, env.make_job(table, [[], [], []], next(tags), dest=dest))
            await env.submit(dest, env.make_job(table, [[], [1, 2], [], [3], []], next(tags), dest=dest, idx64=1))
            await env.submit(dest, env.make_job(table, [], next(tags), dest=dest, idx64=1))
    await env.finish()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_dimensions_and_index_widths(dut):
    """Dimensions 4 to 512 with int32 and int64 offsets and indices, rows at unaligned addresses."""
    env = await Env.create(dut, seed=5, max_cycles=200_000)
    await setup_queues(env, range(2))
    dims = [4, 8, 12, 20, 60, 64, 68, 124, 128, 132, 256, 260, 508, 512]
    tags = tag_counter()
    for number, dim in enumerate(dims):
        table = env.new_table(24, dim, Fmt.FP32, stride=4 * dim + 4 * env.rng.randint(0, 20))
        await env.write_table(number, table)
    for number in range(len(dims)):
        for idx64 in (0, 1):
            desc = env.make_job(number, random_bags(env.rng, 3, 24, longest=4), next(tags), dest=idx64, idx64=idx64)
            await env.submit(idx64, desc)
    await env.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_row_across_4k(dut):
    """Rows and output rows that cross a 4 KiB boundary."""
    env = await Env.create(dut, seed=6, max_cycles=60_000)
    await setup_queues(env, range(1))
    page = env.alloc(3 * 4096, 4096)
    # Row 1 of each table starts 100 bytes (or 4 bytes) before the page boundary
    for number, (dim, gap) in enumerate([(64, 100), (512, 4), (4, 8)]):
        stride = 4 * dim
        table = env.new_table(4, dim, Fmt.FP32, base=page + 4096 * (number + 1) - gap - stride, stride=stride)
        await env.write_table(number, table)
    tags = tag_counter()
    for number in range(3):
        desc = env.make_job(number, [[1], [1, 0, 2], [3, 1]], next(tags))
        desc.out_base = env.alloc(8192, 4096, 4096 - 100)
        desc.out_stride = 4 * [64, 512, 4][number] + 4
        env.output_area(desc, env.tables[number])
        await env.submit(0, desc)
    await env.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_hot_index(dut):
    """One index 64 times in one bag while its miss is outstanding."""
    env = await Env.create(dut, seed=7, max_cycles=60_000)
    env.hbm.set_latency(400)
    await setup_queues(env, range(1))
    await env.write_table(0, env.new_table(8, 32, Fmt.FP32, stride=132))
    tags = tag_counter()
    await env.submit(0, env.make_job(0, [[5] * 64], next(tags)))
    await env.submit(0, env.make_job(0, [[3] * 64, [5, 3] * 32], next(tags), dest=1))
    await env.finish()
    reads = [read.address // 64 for read in env.hbm.log]
    if len(reads) != len(set(reads)):
        dut._log.info("some sectors were read more than once (merging is allowed, not required)")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_back_to_back_tables(dut):
    """Jobs on different tables and dimensions follow each other in one queue."""
    env = await Env.create(dut, seed=8, max_cycles=100_000)
    await setup_queues(env, range(1), weights=[16])
    tables = await fp32_tables(env, [4, 512, 16, 100, 8, 256], rows=32)
    tags = tag_counter()
    for _ in range(3):
        for table in tables:
            desc = env.make_job(table, random_bags(env.rng, 2, 32, longest=3), next(tags), dest=env.rng.getrandbits(1))
            await env.submit(0, desc, ring=False)
    await env.ring_doorbells()
    await env.finish()


def offsets_job(env, table, tag, offsets, idx64=0):
    """A job whose offsets are given as they are, with an index array long enough for them."""
    size = 8 if idx64 else 4
    offsets_at = env.alloc(size * len(offsets), 64)
    env.mem.write(offsets_at, b"".join((o & ((1 << 8 * size) - 1)).to_bytes(size, "little") for o in offsets))
    count = max([o for o in offsets if 0 <= o < 1 << 20] + [1])
    indices_at = env.alloc(size * count, 64)
    env.mem.write(indices_at, b"".join((k % 8).to_bytes(size, "little") for k in range(count)))
    desc = JobDesc(opcode=1, table=table, tag=tag, bags=len(offsets) - 1, offsets=offsets_at, indices=indices_at,
                   idx64=idx64, dest=1)
    return desc


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_malformed_offsets(dut):
    """Every offsets reason at the first, a middle and the last position, each followed by a good job."""
    env = await Env.create(dut, seed=9, max_cycles=150_000)
    await setup_queues(env, range(2))
    await fp32_tables(env, [8], rows=8)
    tags = tag_counter()
    good = list(range(0, 41, 2))
    cases = []
    for position in (0, 10, 20):
        bad = list(good)
        bad[position] = -5
        cases.append((bad, 0))
        bad = list(good)
        bad[position] = 1 << 32
        cases.append((bad, 1))
    for position in (1, 10, 20):
        bad = list(good)
        bad[position] = bad[position - 1] - 1
        cases.append((bad, 0))
        bad = list(good)
        bad[position:] = [o + 65536 for o in bad[position:]]
        cases.append((bad, 1))
    # Two faults, the earlier position decides
    bad = list(good)
    bad[15] = -1
    bad[5] = 3
    cases.append((bad, 0))
    for number, (offsets, idx64) in enumerate(cases):
        queue = number % 2
        desc = offsets_job(env, 0, next(tags), offsets, idx64)
        job = await env.submit(queue, desc)
        if job.results[0].completion.status != Status.REJECTED:
            env.fail(f"case {number} is not malformed in the model: {offsets}")
        await env.submit(queue, env.make_job(0, random_bags(env.rng, 3, 8), next(tags), dest=1))
    await env.finish()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_dispatch_rejections(dut):
    """BAD_FIELD, NO_WEIGHTS and TABLE_INVALID, each followed by a good job in the same queue."""
    env = await Env.create(dut, seed=10, max_cycles=120_000)
    await setup_queues(env, range(2))
    await fp32_tables(env, [16], rows=8)
    # Table 1 committed with a bad dimension, table 2 valid then disabled, table 9 never written
    await env.write_table(1, TableDesc(base=0x1000, last_row=3, stride=64, dim=6, fmt=0))
    await env.write_table(2, env.new_table(8, 16, Fmt.FP32))
    await env.write_table(2, env.tables[2], disable=True)
    tags = tag_counter()
    bags = [[1, 2], [3]]
    bad = [
        dict(opcode=0), dict(opcode=6), dict(opcode=15), dict(out_fmt=3),
        dict(offsets_shift=2), dict(indices_shift=4, idx64=1), dict(pool=Pool.WSUM, weights=[0x3F800000] * 3,
                                                                    weights_shift=2),
        dict(out_base_shift=2), dict(out_stride=60), dict(out_stride=66),
        dict(out_base=(1 << 48) - 64, out_stride=64),
        dict(pool=Pool.WSUM), dict(table=1), dict(table=2), dict(table=9), dict(table=63),
    ]
    for number, fields in enumerate(bad):
        queue = number % 2
        shifts = {k: fields.pop(k) for k in list(fields) if k.endswith("_shift")}
        table = fields.pop("table", 0)
        desc = env.make_job(0, bags, next(tags), **{k: v for k, v in fields.items()
                                                     if k in ("pool", "out_fmt", "idx64", "weights")})
        desc.table = table
        for name, value in fields.items():
            if name not in ("pool", "out_fmt", "idx64", "weights"):
                setattr(desc, name, value)
        desc.offsets += shifts.get("offsets_shift", 0)
        desc.indices += shifts.get("indices_shift", 0)
        desc.weights += shifts.get("weights_shift", 0)
        desc.out_base += shifts.get("out_base_shift", 0)
        job = await env.submit(queue, desc)
        if job.results[0].completion.status != Status.REJECTED:
            env.fail(f"case {fields} is not rejected in the model")
        await env.submit(queue, env.make_job(0, bags, next(tags)))
    await env.finish()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_reset_mid_traffic(dut):
    """Global reset with reads outstanding far beyond 256 cycles, then an access in the first cycle after."""
    env = await Env.create(dut, seed=11, max_cycles=200_000)
    env.hbm.set_latency(600, 1500)
    await setup_queues(env, range(4))
    tables = await fp32_tables(env, [64, 128])
    tags = tag_counter()
    for queue in range(4):
        for _ in range(3):
            await env.submit(queue, env.make_job(env.rng.choice(tables), random_bags(env.rng, 6, 64), next(tags),
                                                 dest=queue % 2))
    for _ in range(200):
        await ClockCycles(dut.clk, 20)
        if env.hbm.outstanding() > 40:
            break
    else:
        env.fail("fewer than 40 reads outstanding before the reset")
    outstanding = env.hbm.outstanding()

    # Reset for 16 cycles, then a register read and write start with the first cycle after it
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 16)
    axil = dut
    dut.rst_n.value = 1
    env.reset_cycles.append(env.cycle)
    axil.s_axil_arvalid.value = 1
    axil.s_axil_araddr.value = regs.ID
    axil.s_axil_awvalid.value = 1
    axil.s_axil_awaddr.value = regs.WDOG_CTRL
    axil.s_axil_wvalid.value = 1
    axil.s_axil_wdata.value = 1234
    axil.s_axil_wstrb.value = 0xF
    accepted = {}
    for cycle in range(1, 4):
        await RisingEdge(dut.clk)
        for name in ("ar", "aw", "w"):
            if name not in accepted and int(getattr(axil, f"s_axil_{name}valid").value) and \
                    int(getattr(axil, f"s_axil_{name}ready").value):
                accepted[name] = cycle
                getattr(axil, f"s_axil_{name}valid").value = 0
    for name in ("ar", "aw", "w"):
        if accepted.get(name, 9) > 2:
            env.fail(f"register slave {name} channel took {accepted.get(name, 'more than 3')} cycles after reset")
    response = await env.axil.read_if.r_channel.recv()
    if int(response.rdata) != 0x4E48534C or int(response.rresp):
        env.fail(f"first read after reset gave {int(response.rdata):#x} with RRESP {int(response.rresp)}")
    response = await env.axil.write_if.b_channel.recv()
    if int(response.bresp) or await env.read(regs.WDOG_CTRL) != 1234:
        env.fail("first write after reset was not taken")
    dut._log.info(f"reset with {outstanding} row reads outstanding; first accesses taken at {accepted}")

    # Everything is back at reset values, and nothing of the old jobs comes out
    await env.wait_cache_ready()
    for queue in range(4):
        for offset in (regs.RING_HEAD, regs.RING_TAIL, regs.CPL_TAIL, regs.CPL_HEAD, regs.QCTRL):
            if await env.qread(queue, offset):
                env.fail(f"queue {queue} register {offset:#x} not cleared by reset")
    if await env.read(regs.TD_VALID_LO) or await env.read(regs.ELOG_COUNT):
        env.fail("table valid bits or error log not cleared by reset")
    env.scoreboard = Scoreboard(env)
    env.tables.clear()
    env.hbm.set_latency(10, 100)
    await ClockCycles(dut.clk, 2000)
    await setup_queues(env, range(4))
    tables = await fp32_tables(env, [64, 128])
    for queue in range(4):
        await env.submit(queue, env.make_job(env.rng.choice(tables), random_bags(env.rng, 4, 64), next(tags),
                                             dest=queue % 2))
    await env.finish()


# Tests of features that may not be built yet

@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_pool_modes_and_formats(dut):
    """Every pooling mode, row format and output format, with special values in FP32 rows."""
    env = await Env.create(dut, seed=12, max_cycles=400_000, backpressure=0.1)
    await setup_queues(env, range(8))
    dims = {Fmt.FP32: 20, Fmt.FP16: 36, Fmt.BF16: 64, Fmt.INT8: 130 - 2, Fmt.INT4: 68}
    for fmt, dim in dims.items():
        await env.write_table(int(fmt), env.new_table(32, dim, fmt, stride=None))
    specials = [0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0x7F800001, 0xFFC00001, 0x00000001,
                0x80000001, 0x007FFFFF, 0x7F7FFFFF, 0xFF7FFFFF, 0x3F800000, 0xBF800000, 0x33800000, 0x477FF000]

    def special_row(row):
        return b"".join(specials[(row * 7 + k * 3) % len(specials)].to_bytes(4, "little") for k in range(16))
    await env.write_table(5, env.new_table(16, 16, Fmt.FP32, fill=special_row))
    tags = tag_counter()
    number = 0
    for fmt in list(dims) + [5]:
        for pool in Pool:
            for out_fmt in OutFmt:
                rows = 16 if fmt == 5 else 32
                bags = random_bags(env.rng, 3, rows, longest=5, empty=0.1)
                weights = None
                if pool == Pool.WSUM:
                    count = sum(len(b) for b in bags)
                    weights = [env.rng.choice(specials[:4] + [0x3F800000, 0x40490FDB, 0xC0000000, 0x3E800000])
                               for _ in range(count)]
                desc = env.make_job(int(fmt), bags, next(tags), pool=pool, out_fmt=out_fmt, dest=number % 2,
                                    weights=weights)
                await env.submit(number % 8, desc)
                number += 1
        await env.check()
    await env.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_out_of_range(dut):
    """Skip and poison at the first, a middle, the last and every position of a bag, in every mode."""
    env = await Env.create(dut, seed=13, max_cycles=200_000)
    await setup_queues(env, range(4))
    await env.write_table(0, env.new_table(10, 12, Fmt.FP32))
    tags = tag_counter()
    bad_values = [-1, 10, 1 << 31, -(1 << 31), (1 << 40), -(1 << 62)]
    number = 0
    for pool in Pool:
        for skip in (0, 1):
            for idx64 in (0, 1):
                bags = []
                for pattern in ("first", "middle", "last", "all", "none"):
                    bag = [env.rng.randrange(10) for _ in range(5)]
                    positions = {"first": [0], "middle": [2], "last": [4], "all": range(5), "none": []}[pattern]
                    for position in positions:
                        choices = bad_values if idx64 else bad_values[:4]
                        bag[position] = env.rng.choice(choices)
                    bags.append(bag)
                weights = [0x3FC00000] * 25 if pool == Pool.WSUM else None
                desc = env.make_job(0, bags, next(tags), pool=pool, skip=skip, idx64=idx64, dest=number % 2,
                                    weights=weights)
                await env.submit(number % 4, desc)
                number += 1
    await env.finish()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_row_read_errors(dut):
    """SLVERR on a sector that three rows of two bags wait on, and DECERR on another."""
    env = await Env.create(dut, seed=14, max_cycles=100_000)
    env.hbm.set_latency(300)
    await setup_queues(env, range(2))
    table = env.new_table(64, 4, Fmt.FP32, base=env.alloc(64 * 16, 64))
    await env.write_table(0, table)
    # Rows 8 to 11 share one sector, rows 20 to 23 another
    env.hbm.errors[(table.base + 8 * 16) // 64] = 2
    env.hbm.errors[(table.base + 20 * 16) // 64] = 3
    env.model.row_faults[(table.base + 8 * 16) // 64] = Reason.ROW_SLVERR
    env.model.row_faults[(table.base + 20 * 16) // 64] = Reason.ROW_DECERR
    tags = tag_counter()
    await env.submit(0, env.make_job(0, [[1, 8, 9], [10, 2], [3]], next(tags)))
    await env.submit(1, env.make_job(0, [[4], [21, 5, 22], [6, 20, 8]], next(tags), dest=1))
    await env.submit(0, env.make_job(0, [[1, 2], [3]], next(tags)))
    await env.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_dropped_and_late_response(dut):
    """A dropped read times out, the sector is read again, and its late response on a reused ID is dropped."""
    env = await Env.create(dut, seed=15, max_cycles=200_000)
    await setup_queues(env, range(1))
    await env.write(regs.WDOG_RD0, 256)
    await env.write(regs.WDOG_RD1, 256)
    env.hbm.set_latency(20, 60)
    table = env.new_table(600, 16, Fmt.FP32, stride=64, base=env.alloc(600 * 64, 64))
    await env.write_table(0, table)
    sector = table.base // 64 + 7
    env.hbm.delays[sector] = 20_000
    env.model.row_faults[sector] = Reason.ROW_TIMEOUT
    tags = tag_counter()
    await env.submit(0, env.make_job(0, [[1, 7], [2]], next(tags)))
    await env.check()
    env.model.row_faults.clear()

    # More than 256 new reads bring every MSHR index round again before the late response
    bags = [list(range(start, start + 20)) for start in range(20, 580, 20)] + [[7, 7]]
    await env.submit(0, env.make_job(0, bags, next(tags), dest=1))
    await env.check()
    env.expected_late = (1, 1)
    late = next(read for read in env.hbm.log if read.address // 64 == sector)
    while env.cycle < late.due + 100:
        await ClockCycles(dut.clk, 100)
    await env.submit(0, env.make_job(0, [[7, 1]], next(tags)))
    await env.finish()
    await check_idle_resources(env)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_port_blocks_ar(dut):
    """Read port 0 holds ARREADY low after 64 reads with more queued behind: every read ends, the job completes."""
    env = await Env.create(dut, seed=16, max_cycles=200_000)
    await setup_queues(env, range(1))
    await env.write(regs.WDOG_RD0, 500)
    await env.write(regs.WDOG_RD1, 500)
    env.hbm.set_latency(30, 80)
    # One row per sector, each looked up once, so a row fails exactly when its one read does
    table = env.new_table(400, 16, Fmt.FP32, stride=64, base=env.alloc(400 * 64, 64))
    await env.write_table(0, table)
    env.hbm.block_after(0, 64)
    tags = tag_counter()
    bags = [list(range(start, start + 10)) for start in range(0, 400, 10)]
    job = await env.submit(0, env.make_job(0, bags, next(tags), dest=1))
    await env.wait_jobs()
    await ClockCycles(dut.clk, 200)

    # The reads that may fail are those given to port 0 that its AR never took, and no
    # other read fails, so a row failed exactly when no port took the read of its sector
    taken = {read.address for read in env.hbm.log}
    failed = [(bag, row) for bag, rows in enumerate(bags) for row in rows if table.row_address(row) not in taken]
    on_port_0 = sum(1 for read in env.hbm.log if read.port == 0)
    dut._log.info(f"port 0 accepted {on_port_0} reads, {len(failed)} rows timed out")
    if not failed:
        env.fail("no row timed out behind the blocked port")
    env.model.failed_rows = {key: Reason.ROW_TIMEOUT for key in failed}
    job.results = [env.expect_result(0, job.desc)]
    env.model.failed_rows = {}

    # The address presented during the block is taken at the release and answered late
    env.hbm.block_after(0, None)
    env.expected_late = (1, 1)
    await ClockCycles(dut.clk, 500)
    await env.submit(0, env.make_job(0, [[1, 2]], next(tags)))
    await env.finish()
    await check_idle_resources(env)
    if env.counters[Reason.ROW_TIMEOUT] != len(failed):
        env.fail(f"ERR_COUNT[ROW_TIMEOUT] is {env.counters[Reason.ROW_TIMEOUT]}, {len(failed)} rows were never read")


def first_failed_read(env, start, end, after=0):
    """(address, beats) of the first control read from number after on that overlaps [start, end)."""
    for _, _, address, beats in env.ctrl_reads[after:]:
        if address < end and start < address + 32 * beats:
            return address, beats
    env.fail(f"no control read overlapped [{start:#x}, {end:#x})")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_control_read_errors(dut):
    """A lost index read while another read of the job is answered, and error responses on control reads."""
    env = await Env.create(dut, seed=17, max_cycles=200_000)
    await setup_queues(env, range(2))
    await env.write(regs.WDOG_CTRL, 300)
    await env.write_table(0, env.new_table(32, 8, Fmt.FP32))
    tags = tag_counter()

    # Lost index read in the middle of a long job; the record's INDEX names the bag it was for
    bags = [[env.rng.randrange(32) for _ in range(10)] for _ in range(100)]
    desc = env.make_job(0, bags, next(tags), dest=1)
    env.ctrl_faults.append((desc.indices + 4 * 500, desc.indices + 4 * 501, "drop"))
    lost = EarlyEnd(Status.REJECTED, Reason.CSR_TIMEOUT, "bag")
    job = await env.submit(0, desc, early=lost)
    await env.submit(0, env.make_job(0, random_bags(env.rng, 4, 32), next(tags), dest=1))
    await env.wait_jobs()
    if not env.ctrl_dropped:
        env.fail("the index read to drop was never issued")
    _, address, beats = env.ctrl_dropped[0]
    lost.first_position = (address - desc.indices) // 4
    dut._log.info(f"lost index read of {beats} beats from position {lost.first_position}; record INDEX "
                  f"{job.record.index}, {job.record.bags_out} bags out, {job.record.bags_poisoned} poisoned")
    if job.record.status != Status.REJECTED:
        env.fail(f"job with a lost index read completed with status {job.record.status}")
    await env.check()

    # SLVERR on the first offsets read rejects in the first pass with nothing output;
    # DECERR on the first index read ends the job early in the bag it was for
    for queue, (array, action) in enumerate([("offsets", "slverr"), ("indices", "decerr")]):
        desc = env.make_job(0, random_bags(env.rng, 3, 32), next(tags), dest=1)
        start = getattr(desc, array)
        env.ctrl_faults.append((start, start + 4, action))
        reads_before = len(env.ctrl_reads)
        if array == "offsets":
            result = env.model.run(desc, queue, env.tables[0], offsets_failure=(Reason.CSR_READ, 0))
            await env.submit(queue, desc, results=[result])
        else:
            failed = EarlyEnd(Status.REJECTED, Reason.CSR_READ, "bag")
            await env.submit(queue, desc, early=failed)
        await env.submit(queue, env.make_job(0, random_bags(env.rng, 3, 32), next(tags), dest=1))
        await env.wait_jobs()
        if array == "indices":
            address, _ = first_failed_read(env, start, start + 4, reads_before)
            failed.first_position = (address - start) // 4
        await env.check()

    # SLVERR on a descriptor fetch: rejected with opcode and tag 0, and the ring moves on
    state = env.queues[1]
    ring_entry = state["ring"] + 64 * (state["tail"] % (1 << state["log2"]))
    env.ctrl_faults.append((ring_entry, ring_entry + 64, "slverr"))
    desc = env.make_job(0, random_bags(env.rng, 3, 32), next(tags), dest=1)
    # Nothing of the descriptor is known, so every count of the record is zero
    result = env.expect_result(1, desc)
    result.completion = CompletionRecord(status=Status.REJECTED, reason=Reason.RING_READ, queue=1)
    result.bags = []
    result.errors = [ErrorRecord(Reason.RING_READ, 1, 0, 0, 0, 0)]
    await env.submit(1, desc, results=[result])
    await env.submit(1, env.make_job(0, random_bags(env.rng, 3, 32), next(tags), dest=1))
    await env.finish()
    await check_idle_resources(env)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_abort(dut):
    """Abort with two jobs of one queue in flight: a record each, PAUSED only once none is in flight."""
    env = await Env.create(dut, seed=18, max_cycles=200_000)
    env.hbm.set_latency(300, 500)
    await setup_queues(env, range(2))
    await env.write_table(0, env.new_table(256, 32, Fmt.FP32))
    tags = tag_counter()
    jobs = []
    for _ in range(3):
        bags = [[env.rng.randrange(256) for _ in range(8)] for _ in range(30)]
        desc = env.make_job(0, bags, next(tags), dest=1)
        jobs.append(await env.submit(0, desc, early=(Status.ABORTED, Reason.ABORTED)))
    other = await env.submit(1, env.make_job(0, random_bags(env.rng, 20, 256), next(tags)))

    for _ in range(500):
        status = await env.qread(0, regs.QSTATUS)
        if (status >> 4) & 7 >= 2:
            break
        await ClockCycles(dut.clk, 4)
    else:
        env.fail("two jobs of queue 0 were never in flight together")
    await env.qwrite(0, regs.QCTRL, regs.QCTRL_ENABLE | regs.QCTRL_ABORT)
    for _ in range(2000):
        status = await env.qread(0, regs.QSTATUS)
        in_flight = (status >> 4) & 7
        if status & regs.QSTATUS_PAUSED:
            if in_flight:
                env.fail(f"QSTATUS reads PAUSED with {in_flight} jobs in flight")
            break
        await ClockCycles(dut.clk, 8)
    else:
        env.fail("queue 0 never read PAUSED after the abort")
    await env.consume_records()
    done = [job for job in jobs if job.record is not None]
    if len(done) < 2:
        env.fail(f"only {len(done)} records after PAUSED, with two jobs in flight at the abort")
    # Only jobs that had not issued all their rows may end ABORTED, and those
    # are the last of the queue, so no job completes normally after one ends ABORTED
    statuses = [job.record.status for job in done]
    if Status.ABORTED in statuses and any(
        status != Status.ABORTED for status in statuses[statuses.index(Status.ABORTED):]
    ):
        env.fail(f"an aborted job is followed by one that ran on: {statuses}")
    if await env.qread(0, regs.QCTRL) & regs.QCTRL_ABORT:
        env.fail("QCTRL.ABORT does not read as zero")

    # Clearing PAUSE resumes from the next descriptor
    await env.qwrite(0, regs.QCTRL, regs.QCTRL_ENABLE)
    await env.submit(0, env.make_job(0, random_bags(env.rng, 3, 256), next(tags)))
    await env.finish()
    if other.record.status != Status.OK:
        env.fail("the other queue's job was disturbed by the abort")
    await check_idle_resources(env)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_queue_reset(dut):
    """Queue reset under traffic: its counts clear, other queues run on undisturbed."""
    env = await Env.create(dut, seed=19, max_cycles=300_000)
    env.hbm.set_latency(100, 400)
    await setup_queues(env, range(4))
    await env.write_table(0, env.new_table(256, 32, Fmt.FP32))
    tags = tag_counter()
    for queue in range(4):
        for _ in range(4):
            bags = [[env.rng.randrange(256) for _ in range(6)] for _ in range(10)]
            await env.submit(queue, env.make_job(0, bags, next(tags), dest=queue % 2),
                             early=(Status.ABORTED, Reason.ABORTED) if queue == 1 else None)
    await env.qwrite(1, regs.IRQ_EN, 1)
    await env.qwrite(1, regs.WEIGHT, 5)
    await ClockCycles(dut.clk, 800)
    await env.qwrite(1, regs.QCTRL, regs.QCTRL_ENABLE | regs.QCTRL_RESET)
    for _ in range(3000):
        status = await env.qread(1, regs.QSTATUS)
        if not status & regs.QSTATUS_RESETTING:
            break
        await ClockCycles(dut.clk, 8)
    else:
        env.fail("queue 1 still RESETTING after 24,000 cycles")
    values = {name: await env.qread(1, offset) for name, offset in (
        ("RING_HEAD", regs.RING_HEAD), ("RING_TAIL", regs.RING_TAIL), ("CPL_HEAD", regs.CPL_HEAD),
        ("CPL_TAIL", regs.CPL_TAIL), ("QCTRL", regs.QCTRL), ("IRQ_STATUS", regs.IRQ_STATUS),
        ("WEIGHT", regs.WEIGHT), ("IRQ_EN", regs.IRQ_EN), ("RING_SIZE", regs.RING_SIZE))}
    expected = dict(RING_HEAD=0, RING_TAIL=0, CPL_HEAD=0, CPL_TAIL=0, QCTRL=regs.QCTRL_ENABLE, IRQ_STATUS=0,
                    WEIGHT=5, IRQ_EN=1, RING_SIZE=6)
    if values != expected:
        env.fail(f"queue 1 after its reset: {values}, expected {expected}")
    completed = [job for job in env.scoreboard.jobs[1] if job.record is not None]
    dut._log.info(f"queue 1 reset after {len(completed)} of its 4 jobs had records")
    env.scoreboard.drop_waiting(1)
    env.queues[1].update(tail=0, consumed=0)

    # The queue starts again from entry 0
    for _ in range(2):
        await env.submit(1, env.make_job(0, random_bags(env.rng, 4, 256), next(tags)))
    await env.finish()
    for queue in (0, 2, 3):
        if any(job.record.status != Status.OK for job in env.scoreboard.jobs[queue]):
            env.fail(f"queue {queue} was disturbed by the reset of queue 1")
    await check_idle_resources(env)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_invalidate(dut):
    """Invalidate-range while misses to the table are in flight, and invalidate-all, ordered with jobs."""
    env = await Env.create(dut, seed=20, max_cycles=200_000)
    await setup_queues(env, range(2))
    table = env.new_table(128, 16, Fmt.FP32, stride=64, base=env.alloc(128 * 64, 64))
    await env.write_table(0, table)
    tags = tag_counter()

    # Queue 1 caches rows 0 to 3
    env.hbm.set_latency(10, 20)
    await env.submit(1, env.make_job(0, [[0, 1, 3]], next(tags)))
    await env.check()

    # Queue 0 misses on row 2 and the rest of the table with slow reads, which return the data of before
    env.hbm.set_latency(1500, 2000)
    slow = env.make_job(0, [[2]] + [list(range(start, start + 8)) for start in range(8, 128, 8)], next(tags))
    old = env.expect_result(0, slow)
    slow_job = await env.submit(0, slow, results=[old])
    for _ in range(100):
        await ClockCycles(dut.clk, 10)
        if any(read.address == table.row_address(2) for read in env.hbm.log):
            break
    else:
        env.fail("the slow read of row 2 was never issued")
    env.hbm.set_latency(10, 20)

    # The host changes rows 0 to 3, invalidates them in queue 1 and reads them again there
    for row in range(4):
        env.mem.write(table.row_address(row), env.random_row(Fmt.FP32, 16))
    env.model.forget_rows()
    await env.submit(1, JobDesc(opcode=2, tag=next(tags), inv_start=table.base + 4, inv_end=table.base + 4 * 64 - 4))
    fresh = await env.submit(1, env.make_job(0, [[0, 1], [2, 3], [3]], next(tags)))
    await env.check(max_cycles=20_000)
    if fresh.record_time > slow_job.record_time:
        dut._log.info("the invalidate finished after the slow job, so the reads were not in flight")

    # Invalidate-all between two reads of a changed row
    await env.submit(1, env.make_job(0, [[0, 1, 2, 3]], next(tags), dest=1))
    await env.check()
    for row in range(4):
        env.mem.write(table.row_address(row), env.random_row(Fmt.FP32, 16))
    env.model.forget_rows()
    await env.submit(1, JobDesc(opcode=3, tag=next(tags)))
    await env.submit(1, env.make_job(0, [[0, 1, 2, 3]], next(tags), dest=1))
    await env.finish()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_mean_long_bag(dut):
    """One bag of 65,535 indices under mean pooling."""
    env = await Env.create(dut, seed=21, max_cycles=600_000)
    await setup_queues(env, range(1))
    await env.write_table(0, env.new_table(16, 4, Fmt.FP32))
    bag = [env.rng.randrange(16) for _ in range(65535)]
    await env.submit(0, env.make_job(0, [bag, [3]], 0x6553, pool=Pool.MEAN, dest=1))
    await env.finish(max_cycles=550_000)


async def ecc_case(env, ram, double, tags, table_number):
    """Inject one error into a RAM, run the traffic that writes and reads it, and say what is expected."""
    bit = 2 * (env.rng.randrange(8))
    if ram in CACHE_REASONS:
        await ecc_cache_case(env, ram, double, bit, tags, table_number)
        return
    await env.write(regs.ECC_INJECT, ram | (int(double) << 8) | (bit << 16) | (1 << 31))
    if await env.read(regs.ECC_INJECT) >> 31 != 1 and ram not in (Ram.DESC,):
        env.dut._log.info(f"RAM {ram}: ARM already consumed")
    base = env.tables[table_number]
    # A double error counts exactly once in its RAM, whatever reads meet it, and so
    # does a single error in a RAM whose words are each read once
    if ram in (Ram.ERRLOG, Ram.ROB, Ram.ACC, Ram.META):
        env.exact_single.add(ram)
    low_single, low_double, high_double = env.expected_ecc.get(ram, (0, 0, 0))
    env.expected_ecc[ram] = (low_single + int(not double), low_double + int(double), high_double + int(double))
    queue = 0
    if ram == Ram.DESC:
        await env.write_table(table_number, base, check=False)
        desc = env.make_job(table_number, [[1, 2]], next(tags))
        if double:
            await env.submit(queue, desc, results=[env.model.run(desc, queue, None, Reason.TABLE_ECC)])
            await env.check()
            await env.write_table(table_number, base)
        else:
            await env.submit(queue, desc)
    elif ram == Ram.ERRLOG:
        desc = env.make_job(40, [[1]], next(tags), dest=1)
        result = env.expect_result(queue, desc)
        if double:
            # The record is the word stored with the error, so it comes out with ECC set and no other
            result.errors = []
        await env.submit(queue, desc, results=[result])
        await env.check()
        if double and sum(ecc for _, ecc in env.records) != 1:
            env.fail(f"{sum(ecc for _, ecc in env.records)} error records with ECC set after one double error "
                     f"in the log")
    elif ram == Ram.CSRBUF:
        # The first words the job writes into the buffer are those of its first offsets pass,
        # so the job is rejected before any bag opens, with the word's first offset as INDEX
        desc = env.make_job(table_number, [[1, 2], [3]], next(tags))
        failure = (Reason.CSR_ECC, 0) if double else None
        await env.submit(queue, desc, results=[env.model.run(desc, queue, base, offsets_failure=failure)])
    elif ram == Ram.ROB:
        env.hbm.set_latency(20)
        desc = env.make_job(table_number, [[6]], next(tags))
        if double:
            env.model.failed_rows = {(0, 6): Reason.ROB_ECC}
        await env.submit(queue, desc)
        env.model.failed_rows = {}
    elif ram == Ram.ACC:
        # The next accumulator write is the word of bag 0: that bag is poisoned, its record has INDEX zero
        desc = env.make_job(table_number, [[8, 9]], next(tags))
        if double:
            env.model.failed_bags = {0: Reason.ACC_ECC}
        await env.submit(queue, desc)
        env.model.failed_bags = {}
    elif ram == Ram.META:
        # The next metadata write is the word of the job's first row (index 10 of bag 0),
        # which is left out of its bag; the bag is poisoned and the job runs on
        desc = env.make_job(table_number, [[10, 11]], next(tags))
        if double:
            env.model.failed_rows = {(0, 10): Reason.META_ECC}
        await env.submit(queue, desc)
        env.model.failed_rows = {}
    await env.check()


CACHE_REASONS = {Ram.TAG: Reason.CACHE_TAG_ECC, Ram.LRU: Reason.LRU_ECC, Ram.DATA: Reason.CACHE_DATA_ECC}


async def ecc_cache_case(env, ram, double, bit, tags, table_number):
    """One error in a cache word: a job fills row 5's line with the error armed, the next one looks it up."""
    queue = 0
    row = 5
    table = env.tables[table_number]
    reason = CACHE_REASONS[ram]
    row_sectors = sectors(table.row_address(row), table.row_size)
    env.hbm.set_latency(20)

    # Earlier cases read row 5, so its line leaves the cache before the arm
    start = table.row_address(row)
    await env.submit(queue, JobDesc(opcode=2, tag=next(tags), inv_start=start, inv_end=start + table.row_size))
    await env.check()
    single_before = await env.read(regs.ecc_single(ram))
    double_before = await env.read(regs.ecc_double(ram))

    await env.write(regs.ECC_INJECT, ram | (int(double) << 8) | (bit << 16) | (1 << 31))
    mark = len(env.hbm.log)
    await env.submit(queue, env.make_job(table_number, [[row]], next(tags)))
    await env.wait_jobs()
    problems = []
    filled = sorted({read.address // 64 for read in env.hbm.log[mark:]})
    if filled != row_sectors:
        problems.append(f"the fill job read sectors {[hex(s) for s in filled]}, expected row {row}'s "
                        f"{[hex(s) for s in row_sectors]}")
    if await env.read(regs.ECC_INJECT) >> 31:
        problems.append(f"ARM is still set after the job that filled row {row}'s line")

    # Each bag looks up every sector of the row once. However many of these
    # lookups meet the double error, it gives one record and one count.
    low_single, low_double, high_double = env.expected_ecc.get(ram, (0, 0, 0))
    if double:
        env.expected_ecc[ram] = (low_single, low_double + 1, high_double + 1)
        env.expected_errors.append(ErrorRecord(reason, 0, 0, 0, 0, None))
    else:
        env.expected_ecc[ram] = (low_single + 1, low_double, high_double)
    mark = len(env.hbm.log)
    await env.submit(queue, env.make_job(table_number, [[row], [row]], next(tags)))
    await env.check()

    # Counters and records of this case alone
    singles = await env.read(regs.ecc_single(ram)) - single_before
    doubles = await env.read(regs.ecc_double(ram)) - double_before
    found = [record for record, _ in env.records if record.reason == reason]
    reread = {read.address // 64 for read in env.hbm.log[mark:]}
    env.dut._log.info(f"RAM {ram.name} {'double' if double else 'single'}, bit {bit}: row {row} in sectors "
                      f"{[hex(s) for s in row_sectors]}, ECC_SINGLE +{singles}, ECC_DOUBLE +{doubles}, "
                      f"records at {[hex(record.index) for record in found]}, sectors read by the lookups "
                      f"{[hex(s) for s in sorted(reread)]}")
    if double:
        if singles:
            problems.append(f"ECC_SINGLE rose by {singles} after a double error")
        if (doubles, len(found)) != (1, 1):
            problems.append(f"ECC_DOUBLE rose by {doubles} with {len(found)} {reason.name} records, expected one "
                            f"of each")
        # The ages an LRU double error resets do not show at the ports, so that case
        # is checked by its records, counters and output only
        for record in found:
            if record.index not in row_sectors:
                problems.append(f"{reason.name} record INDEX {record.index:#x} is not a sector of row {row} "
                                f"{[hex(s) for s in row_sectors]}")
            elif ram != Ram.LRU and record.index not in reread:
                problems.append(f"sector {record.index:#x} of the {reason.name} record was not read again")
    elif singles != 1:
        problems.append(f"ECC_SINGLE rose by {singles} after one single error, expected exactly 1")
    if problems:
        env.fail(f"RAM {ram.name} {'double' if double else 'single'}: " + "; ".join(problems))


# RAMs whose words hold a row's format, its bytes or what the bag makes of them
FP8_ECC_RAMS = (Ram.DESC, Ram.TAG, Ram.DATA, Ram.ROB, Ram.ACC, Ram.META)


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_ecc_matrix(dut):
    """A single and a double error injected into every RAM, one at a time, then the row RAMs with FP8 rows."""
    env = await Env.create(dut, seed=22, max_cycles=800_000)
    await setup_queues(env, range(1))
    await env.write_table(0, env.new_table(64, 16, Fmt.FP32))
    tags = tag_counter()
    failures = []
    for ram in Ram:
        for double in (False, True):
            try:
                await ecc_case(env, ram, double, tags, 0)
            except AssertionError as error:
                failures.append(f"{ram.name} {'double' if double else 'single'}: {error}")
                env.failures.clear()

    # The FP8 tables come after the FP32 cases, so those draw as before
    await env.write_table(1, env.new_table(64, 64, Fmt.FP8_E4M3, stride=68))
    await env.write_table(2, env.new_table(64, 128, Fmt.FP8_E5M2))
    for number, ram in enumerate(FP8_ECC_RAMS):
        for double in (False, True):
            table_number = 1 + (number + double) % 2
            try:
                await ecc_case(env, ram, double, tags, table_number)
            except AssertionError as error:
                failures.append(f"{ram.name} {'double' if double else 'single'} "
                                f"{Fmt(env.tables[table_number].fmt).name}: {error}")
                env.failures.clear()
    await env.finish()
    if failures:
        env.fail(f"{len(failures)} ECC cases failed: " + "; ".join(failures))


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_perf_lane_occupancy(dut):
    """INT8, D = 128, bags of 40, all hits, 200 bags, stream output: lanes busy at least 85% of the cycles."""
    env = await Env.create(dut, seed=23, max_cycles=400_000)
    await setup_queues(env, range(1))
    await expect_all_ways(env, 0)
    table = env.new_table(400, 128, Fmt.INT8, stride=192, base=env.alloc(400 * 192, 64))
    await env.write_table(0, table)
    bags = [[env.rng.randrange(400) for _ in range(40)] for _ in range(200)]
    occupancy = await perf.lane_occupancy(env, 0, bags, 128, tag_counter(), "lane_occupancy",
                                          "test_perf_lane_occupancy")
    if occupancy < 0.85:
        env.fail(f"lane occupancy {100 * occupancy:.1f}% is below the 85% target")


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_perf_read_bandwidth(dut):
    """FP32, D = 64, bags of 40, all misses, 200-cycle latency, 200 bags: at least 55% of 128 B per cycle."""
    env = await Env.create(dut, seed=24, max_cycles=400_000)
    await setup_queues(env, range(1))
    await expect_all_ways(env, 0)
    table = env.new_table(8000, 64, Fmt.FP32, stride=256, base=env.alloc(8000 * 256, 64))
    await env.write_table(0, table)
    env.hbm.set_fixed_latency(200)
    rows = list(range(8000))
    env.rng.shuffle(rows)
    bags = [rows[40 * k:40 * (k + 1)] for k in range(200)]
    env.doorbell_cycles.clear()
    start = perf.Snapshot(env)
    job = await env.submit(0, env.make_job(0, bags, 0x0B0B))
    await env.wait_jobs(max_cycles=300_000)
    end = perf.Snapshot(env)
    cycles = job.record_cycle - env.doorbell_cycles[0]

    # Every row is read once, as four sectors
    data = 64 * len(env.hbm.log)
    bandwidth = data / cycles / 128
    dut._log.info(perf.perf_line(
        "read_bandwidth", bandwidth, 0.55,
        f"{data} bytes in {cycles} cycles from the first doorbell to the last completion, "
        f"test_perf_read_bandwidth"))
    perf.report(env, start, end)
    await env.finish()
    if data != 8000 * 256:
        env.fail(f"{data} bytes read for 8000 rows of 256 bytes, all misses")
    if bandwidth < 0.55:
        env.fail(f"read bandwidth {100 * bandwidth:.1f}% is below the 55% target")
