"""nh_regs bench: the prefetch counters, STATUS.PF_BUSY and the CACHE_WAYS and TD_COMMIT pulses, over AXI4-Lite."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from nh_structs import Record

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

REG_STATUS = 0x0008
REG_TD_BASE_LO = 0x0040
REG_TD_LAST_ROW = 0x0048
REG_TD_CFG = 0x004C
REG_TD_COMMIT = 0x0050
REG_PF_COUNT = 0x0240
PF_NAMES = ["PF_ROWS", "PF_SKIPPED", "PF_ROWS_DROPPED", "PF_PRESENT", "PF_FETCHED", "PF_DROPPED"]
PF_FIELDS = ["rows", "skipped", "rows_dropped", "present", "fetched", "dropped"]
NUM_QUEUES = 8
Q_CACHE_WAYS = 0x3C
RESP_OKAY, RESP_SLVERR = 0, 2
FMT_FP32 = 0

PF_COUNT = Record("pf_count_t", [("rows", 1), ("skipped", 1), ("rows_dropped", 17), ("present", 2), ("fetched", 2),
                                 ("dropped", 7)])
QUEUE_CFG = Record("queue_cfg_t", [("ring_base", 48), ("ring_size_log2", 5), ("ring_tail", 16), ("cpl_base", 48),
                                   ("cpl_size_log2", 5), ("cpl_head", 16), ("weight", 8), ("enable", 1),
                                   ("pause", 1), ("cache_ways", 8)])
TABLE_DESC = Record("table_desc_t", [("base", 48), ("last_row", 32), ("stride", 16), ("dim", 10), ("fmt", 3)])
TDESC_RSP = Record("tdesc_rsp_t", [("desc", TABLE_DESC.width), ("ok", 1), ("reason", 5), ("end_at_limit", 1)])

# The tdesc unit beside nh_regs in the bench top stays idle here
TDESC_INPUTS = ["i_commit_valid", "i_commit_disable", "i_commit_table", "i_commit_desc", "i_req_valid",
                "i_req_table", "i_bad_valid", "i_bad_table", "i_inject_arm", "i_inject_double", "i_inject_bit"]
REGS_INPUTS = ["i_s_axil_awvalid", "i_s_axil_awaddr", "i_s_axil_wvalid", "i_s_axil_wdata", "i_s_axil_wstrb",
               "i_s_axil_bready", "i_s_axil_arvalid", "i_s_axil_araddr", "i_s_axil_rready", "i_tdesc_req_valid",
               "i_tdesc_req_table", "i_cache_ready", "i_pf_busy", "i_pf_count", "i_err_valid", "i_err_event",
               "i_ecc_count", "i_lookup_count", "i_table_bad_valid", "i_table_bad_table", "i_checks_off"]


def idle_inputs(dut, names):
    for name in names:
        getattr(dut, name).value = 0


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.w_cycles = []
        self.b_cycles = []
        self.ways_pulses = []
        self.commit_pulses = []
        self.lookups = []
        self.responses = []
        self.ways_seen = None

    async def monitor(self):
        """Cycle numbers of the W handshakes, write responses, pulses and table lookups taken."""
        dut = self.dut
        while True:
            await RisingEdge(dut.i_clk)
            self.cycle += 1
            if int(dut.i_s_axil_wvalid.value) and int(dut.o_s_axil_wready.value):
                self.w_cycles.append(self.cycle)
            if int(dut.o_s_axil_bvalid.value) and int(dut.i_s_axil_bready.value):
                self.b_cycles.append(self.cycle)
            ways = dut.o_ways_write.value.to_unsigned()
            if ways:
                self.ways_pulses.append((self.cycle, ways))
            if self.ways_seen is not None:
                self.ways_seen.append([self.queue_ways(queue) for queue in range(NUM_QUEUES)])
            if int(dut.o_commit_valid.value):
                self.commit_pulses.append((self.cycle, dut.o_commit_table.value.to_unsigned()))
            if int(dut.i_tdesc_req_valid.value) and int(dut.o_tdesc_req_ready.value):
                self.lookups.append(self.cycle)
            if int(dut.o_tdesc_rsp_valid.value):
                self.responses.append(TDESC_RSP.unpack(dut.o_tdesc_rsp.value.to_unsigned()))

    async def write(self, addr, data, strobe=0xF):
        """One write with AW and W offered together; returns the response code."""
        dut = self.dut
        dut.i_s_axil_awaddr.value = addr
        dut.i_s_axil_wdata.value = data
        dut.i_s_axil_wstrb.value = strobe
        dut.i_s_axil_awvalid.value = 1
        dut.i_s_axil_wvalid.value = 1
        dut.i_s_axil_bready.value = 1
        aw_done = w_done = False
        while not (aw_done and w_done):
            await RisingEdge(dut.i_clk)
            aw_done = aw_done or bool(int(dut.o_s_axil_awready.value))
            w_done = w_done or bool(int(dut.o_s_axil_wready.value))
            await FallingEdge(dut.i_clk)
            if aw_done:
                dut.i_s_axil_awvalid.value = 0
            if w_done:
                dut.i_s_axil_wvalid.value = 0
        for _ in range(20):
            await RisingEdge(dut.i_clk)
            if int(dut.o_s_axil_bvalid.value):
                resp = dut.o_s_axil_bresp.value.to_unsigned()
                await FallingEdge(dut.i_clk)
                dut.i_s_axil_bready.value = 0
                return resp
        raise AssertionError(f"no write response for 0x{addr:04x}")

    async def read(self, addr):
        dut = self.dut
        dut.i_s_axil_araddr.value = addr
        dut.i_s_axil_arvalid.value = 1
        dut.i_s_axil_rready.value = 1
        while True:
            await RisingEdge(dut.i_clk)
            taken = int(dut.o_s_axil_arready.value)
            await FallingEdge(dut.i_clk)
            if taken:
                break
        dut.i_s_axil_arvalid.value = 0
        for _ in range(5):
            await RisingEdge(dut.i_clk)
            if int(dut.o_s_axil_rvalid.value):
                data = dut.o_s_axil_rdata.value.to_unsigned()
                resp = dut.o_s_axil_rresp.value.to_unsigned()
                await FallingEdge(dut.i_clk)
                dut.i_s_axil_rready.value = 0
                return data, resp
        raise AssertionError(f"no read data for 0x{addr:04x}")

    def queue_ways(self, queue):
        cfg = self.dut.o_queue_cfg.value.to_unsigned() >> (QUEUE_CFG.width * queue)
        return QUEUE_CFG.unpack(cfg & ((1 << QUEUE_CFG.width) - 1))["cache_ways"]


async def start(dut):
    cocotb.start_soon(Clock(dut.i_clk, 2500, unit="ps").start())
    PF_COUNT.check_port(dut.i_pf_count)
    QUEUE_CFG.check_port(dut.o_queue_cfg, NUM_QUEUES)
    TDESC_RSP.check_port(dut.o_tdesc_rsp)
    dut.i_rst_n.value = 0
    idle_inputs(dut, TDESC_INPUTS + REGS_INPUTS)
    for _ in range(3):
        await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    await FallingEdge(dut.i_clk)
    bench = Bench(dut)
    cocotb.start_soon(bench.monitor())
    return bench


@cocotb.test()
async def prefetch_counters(dut):
    """Random increments add up in the six counters, and a clearing write keeps only the increments after it.

    A write is taken two cycles after W (AW and W come together here), and its clear wins over an increment in
    that cycle.
    """
    bench = await start(dut)
    rng = random.Random(SEED + 10)
    limits = [1, 1, (1 << 17) - 1, 2, 2, (1 << 7) - 1]
    steps = {}
    state = {"run": True}

    # The increments driven after a falling edge are counted at the next rising edge
    async def drive():
        while state["run"]:
            step = [rng.randint(1, limit) if rng.random() < 0.8 else 0 for limit in limits]
            dut.i_pf_count.value = PF_COUNT.pack(**dict(zip(PF_FIELDS, step)))
            steps[bench.cycle + 1] = step
            await FallingEdge(dut.i_clk)
        dut.i_pf_count.value = 0

    driver = cocotb.start_soon(drive())
    clears = {}
    for _ in range(4):
        for _ in range(rng.randint(20, 60)):
            await FallingEdge(dut.i_clk)
        index = rng.randrange(len(PF_FIELDS))
        assert await bench.write(REG_PF_COUNT + 4 * index, rng.randrange(1 << 32)) == RESP_OKAY
        clears[bench.w_cycles[-1] + 1] = index
    state["run"] = False
    await driver
    await FallingEdge(dut.i_clk)

    expected = [0] * len(PF_FIELDS)
    clear_on_step = 0
    for cycle in sorted(steps):
        for index, step in enumerate(steps[cycle]):
            if clears.get(cycle) == index:
                expected[index] = 0
                clear_on_step += step != 0
            else:
                expected[index] = (expected[index] + step) & 0xFFFFFFFF
    assert clear_on_step > 0, "no clear met an increment of its counter"
    for index, name in enumerate(PF_NAMES):
        value, resp = await bench.read(REG_PF_COUNT + 4 * index)
        assert resp == RESP_OKAY and value == expected[index], \
            f"{name}: read {value} ({resp}), expected {expected[index]}"

    # Every counter clears
    for index in range(len(PF_NAMES)):
        await bench.write(REG_PF_COUNT + 4 * index, 0)
    for index, name in enumerate(PF_NAMES):
        value, _ = await bench.read(REG_PF_COUNT + 4 * index)
        assert value == 0, f"{name}: {value} after its clear"

    # Past the last counter is not a register
    for addr in (REG_PF_COUNT + 0x18, REG_PF_COUNT + 0x1C):
        _, resp = await bench.read(addr)
        assert resp == RESP_SLVERR, f"read of 0x{addr:04x} answered {resp}"
        assert await bench.write(addr, 0) == RESP_SLVERR, f"write of 0x{addr:04x} accepted"


@cocotb.test()
async def counter_wrap(dut):
    """A counter wraps at 32 bits: PF_ROWS_DROPPED crosses 2^32 with the largest increments."""
    bench = await start(dut)
    step = (1 << 17) - 1
    cycles = (1 << 32) // step + 1
    dut.i_pf_count.value = PF_COUNT.pack(rows_dropped=step, present=1)
    await ClockCycles(dut.i_clk, cycles)
    await FallingEdge(dut.i_clk)
    dut.i_pf_count.value = 0
    await FallingEdge(dut.i_clk)
    value, _ = await bench.read(REG_PF_COUNT + 8)
    assert value == (cycles * step) & 0xFFFFFFFF, f"PF_ROWS_DROPPED {value:#x} after {cycles} steps of {step}"
    value, _ = await bench.read(REG_PF_COUNT + 12)
    assert value == cycles, f"PF_PRESENT {value} after {cycles} cycles"


@cocotb.test()
async def status_pf_busy(dut):
    """STATUS[1] follows PF_BUSY and STATUS[0] CACHE_READY."""
    bench = await start(dut)
    for busy, ready in ((0, 0), (1, 0), (1, 1), (0, 1)):
        dut.i_pf_busy.value = busy
        dut.i_cache_ready.value = ready
        await FallingEdge(dut.i_clk)
        value, resp = await bench.read(REG_STATUS)
        assert resp == RESP_OKAY and value == (busy << 1 | ready), f"STATUS {value:#x} with PF_BUSY {busy}"


@cocotb.test()
async def ways_write_pulse(dut):
    """A CACHE_WAYS write pulses its queue's bit for one cycle, two cycles after W, with the new value and the response.

    A write of another register, and of CACHE_WAYS with a bad strobe, raises no pulse.
    """
    bench = await start(dut)
    rng = random.Random(SEED + 11)
    bench.ways_seen = [None] * bench.cycle
    for queue in rng.sample(range(NUM_QUEUES), 4):
        old = bench.queue_ways(queue)
        value = old ^ rng.randrange(1, 256)
        pulses = len(bench.ways_pulses)
        assert await bench.write(0x1000 + 0x40 * queue + Q_CACHE_WAYS, value) == RESP_OKAY
        await FallingEdge(dut.i_clk)
        assert len(bench.ways_pulses) == pulses + 1, f"queue {queue}: {len(bench.ways_pulses) - pulses} pulses"
        cycle, mask = bench.ways_pulses[-1]
        assert mask == 1 << queue, f"queue {queue}: pulse mask {mask:#x}"
        assert cycle == bench.w_cycles[-1] + 2, f"queue {queue}: pulse {cycle - bench.w_cycles[-1]} cycles after W"
        assert bench.b_cycles[-1] >= cycle, f"queue {queue}: response {cycle - bench.b_cycles[-1]} cycles early"
        # Dispatch reads the old value up to the cycle before the pulse and the new one from the pulse on
        assert bench.ways_seen[cycle - 1][queue] == value, f"queue {queue}: CACHE_WAYS not new in the pulse cycle"
        assert bench.ways_seen[cycle - 2][queue] == old, f"queue {queue}: CACHE_WAYS new before the pulse"
    pulses = len(bench.ways_pulses)
    assert await bench.write(0x1000 + Q_CACHE_WAYS - 4, 0) == RESP_OKAY
    assert await bench.write(0x1000 + Q_CACHE_WAYS, 0, strobe=0x3) == RESP_SLVERR
    for _ in range(4):
        await FallingEdge(dut.i_clk)
    assert len(bench.ways_pulses) == pulses, "pulse without a CACHE_WAYS write"


@cocotb.test()
async def commit_pulse(dut):
    """A TD_COMMIT pulses with its table two cycles after W, ahead of its response and of every lookup that sees it.

    Lookups asked for around the commit are taken before the pulse (old descriptor) or after the commit has
    written (new descriptor), never in between. DISABLE pulses too and clears the valid bit.
    """
    bench = await start(dut)
    rng = random.Random(SEED + 12)
    table = rng.randrange(64)
    old = dict(base=0x1000, last_row=100, stride=64, dim=16, fmt=FMT_FP32)
    new = dict(base=0x8000, last_row=200, stride=128, dim=32, fmt=FMT_FP32)

    async def stage(desc):
        await bench.write(REG_TD_BASE_LO, desc["base"])
        await bench.write(REG_TD_LAST_ROW, desc["last_row"])
        await bench.write(REG_TD_CFG, desc["stride"] | desc["dim"] << 16 | desc["fmt"] << 28)

    await stage(old)
    assert await bench.write(REG_TD_COMMIT, table) == RESP_OKAY
    await stage(new)

    # Keep asking for lookups of the table while the commit runs
    state = {"run": True}

    async def looker():
        dut.i_tdesc_req_table.value = table
        while state["run"]:
            dut.i_tdesc_req_valid.value = 1
            await FallingEdge(dut.i_clk)
        dut.i_tdesc_req_valid.value = 0

    lookups_before = len(bench.lookups)
    responses_before = len(bench.responses)
    look = cocotb.start_soon(looker())
    await FallingEdge(dut.i_clk)
    assert await bench.write(REG_TD_COMMIT, table) == RESP_OKAY
    for _ in range(3):
        await FallingEdge(dut.i_clk)
    state["run"] = False
    await look
    for _ in range(5):
        await FallingEdge(dut.i_clk)

    pulse_cycle, pulse_table = bench.commit_pulses[-1]
    w_cycle = bench.w_cycles[-1]
    assert pulse_table == table, f"pulse names table {pulse_table}, commit of {table}"
    assert pulse_cycle == w_cycle + 2, f"commit pulse {pulse_cycle - w_cycle} cycles after W"
    assert bench.b_cycles[-1] >= pulse_cycle, "commit response ahead of its pulse"
    lookups = bench.lookups[lookups_before:]
    responses = bench.responses[responses_before:]
    assert len(lookups) == len(responses), f"{len(lookups)} lookups, {len(responses)} answers"
    for cycle, rsp in zip(lookups, responses):
        assert not pulse_cycle <= cycle < pulse_cycle + 3, f"lookup taken {cycle - pulse_cycle} cycles after the pulse"
        got = TABLE_DESC.unpack(rsp["desc"])
        want = old if cycle < pulse_cycle else new
        assert rsp["ok"] == 1 and got == want, f"lookup in cycle {cycle - pulse_cycle} from the pulse: {rsp}"
    assert any(cycle < pulse_cycle for cycle in lookups) and any(cycle > pulse_cycle for cycle in lookups), \
        f"lookups {[cycle - pulse_cycle for cycle in lookups]} do not straddle the pulse"

    # DISABLE pulses as well
    pulses = len(bench.commit_pulses)
    assert await bench.write(REG_TD_COMMIT, table | 1 << 31) == RESP_OKAY
    assert len(bench.commit_pulses) == pulses + 1 and bench.commit_pulses[-1][1] == table
    value, _ = await bench.read(REG_TD_COMMIT)
    assert value == table, f"TD_COMMIT reads {value:#x} after DISABLE"


# Registers and fields of the UPDATE job
REG_VERSION = 0x0004
REG_ECC_INJECT = 0x0020
REG_TD_BAD_LO = 0x0060
REG_TD_BAD_HI = 0x0064
REG_ELOG_POP = 0x0088
REG_ELOG_HEAD1 = 0x0094
REG_ERR_COUNT = 0x0100
REG_ECC_COUNT = 0x0180
RAM_UPD = 9
NUM_RAMS = 10
SRC_UPD = 9
ERR_ACC_ECC = 19
ERR_ROWS_BAD = 30
ERR_TABLE_BAD = 31
ERR_EVENT = Record("err_event_t", [("reason", 5), ("queue", 3), ("job_tag", 16), ("bag", 16), ("table_id", 6),
                                   ("index", 64), ("row_bag", 1)])
ECC_COUNT = Record("ecc_count_t", [("single", 2), ("double", 2)])
ECC_INJECT = Record("ecc_inject_t", [("arm", NUM_RAMS), ("double", 1), ("bit_pos", 11)])


async def stage_table(bench, desc):
    await bench.write(REG_TD_BASE_LO, desc["base"] & 0xFFFF_FFFF)
    await bench.write(REG_TD_LAST_ROW, desc["last_row"])
    await bench.write(REG_TD_CFG, desc["stride"] | desc["dim"] << 16 | desc["fmt"] << 28)


async def mark_bad(bench, table):
    dut = bench.dut
    dut.i_table_bad_table.value = table
    dut.i_table_bad_valid.value = 1
    await FallingEdge(dut.i_clk)
    dut.i_table_bad_valid.value = 0
    await FallingEdge(dut.i_clk)


async def read_marks(bench):
    low, resp_low = await bench.read(REG_TD_BAD_LO)
    high, resp_high = await bench.read(REG_TD_BAD_HI)
    assert resp_low == RESP_OKAY and resp_high == RESP_OKAY
    return high << 32 | low


async def lookup(bench, table):
    dut = bench.dut
    before = len(bench.responses)
    dut.i_tdesc_req_table.value = table
    dut.i_tdesc_req_valid.value = 1
    while True:
        await RisingEdge(dut.i_clk)
        taken = int(dut.o_tdesc_req_ready.value)
        await FallingEdge(dut.i_clk)
        if taken:
            break
    dut.i_tdesc_req_valid.value = 0
    for _ in range(5):
        await FallingEdge(dut.i_clk)
    assert len(bench.responses) == before + 1, f"lookup of table {table}: {len(bench.responses) - before} answers"
    return bench.responses[-1]


@cocotb.test()
async def table_bad_marks(dut):
    """TD_BAD_LO and TD_BAD_HI show the marks, the lookup answers TABLE_BAD, and every kind of TD_COMMIT clears.

    Marks of a table in each half are set through the mark port. A valid commit, an invalid one and one with
    DISABLE each clear only their own table's mark, and the registers ignore writes.
    """
    bench = await start(dut)
    rng = random.Random(SEED + 13)
    low_table, high_table = rng.randrange(32), rng.randrange(32, 64)
    desc = dict(base=0x10000, last_row=100, stride=80, dim=16, fmt=FMT_FP32)
    await stage_table(bench, desc)
    for table in (low_table, high_table):
        assert await bench.write(REG_TD_COMMIT, table) == RESP_OKAY
    assert await read_marks(bench) == 0

    for table in (low_table, high_table):
        await mark_bad(bench, table)
    marks = 1 << low_table | 1 << high_table
    assert await read_marks(bench) == marks, f"marks {await read_marks(bench):#x}"
    for table in (low_table, high_table):
        rsp = await lookup(bench, table)
        assert rsp["ok"] == 0 and rsp["reason"] == ERR_TABLE_BAD, f"table {table}: {rsp}"
    assert await bench.write(REG_TD_BAD_LO, 0) == RESP_OKAY
    assert await bench.write(REG_TD_BAD_HI, 0) == RESP_OKAY
    assert await read_marks(bench) == marks, "a write changed the marks"

    # A valid commit of one table clears its mark alone
    assert await bench.write(REG_TD_COMMIT, low_table) == RESP_OKAY
    assert await read_marks(bench) == 1 << high_table
    rsp = await lookup(bench, low_table)
    assert rsp["ok"] == 1, f"table {low_table} after its commit: {rsp}"

    # DISABLE clears, and so does an invalid commit
    assert await bench.write(REG_TD_COMMIT, high_table | 1 << 31) == RESP_OKAY
    assert await read_marks(bench) == 0
    await mark_bad(bench, low_table)
    assert await read_marks(bench) == 1 << low_table
    await stage_table(bench, dict(desc, dim=6))
    assert await bench.write(REG_TD_COMMIT, low_table) == RESP_OKAY
    value, _ = await bench.read(REG_TD_COMMIT)
    assert value == low_table, f"TD_COMMIT reads {value:#x} after an invalid commit"
    assert await read_marks(bench) == 0


@cocotb.test()
async def update_fields(dut):
    """VERSION, ELOG_HEAD1 ROW_BAG, ERR_COUNT of ROWS_BAD and TABLE_BAD, and RAM 9 in the ECC counters and ECC_INJECT."""
    bench = await start(dut)
    rng = random.Random(SEED + 14)
    value, resp = await bench.read(REG_VERSION)
    assert resp == RESP_OKAY and value == 0x0001_0300, f"VERSION {value:#x}"

    # Records with and without ROW_BAG, in order, and the counts of the two new reasons
    ERR_EVENT.check_port(dut.i_err_event, SRC_UPD + 1)
    events = [dict(reason=ERR_ACC_ECC, queue=3, job_tag=0x1234, bag=77, table_id=12, row_bag=1),
              dict(reason=ERR_ROWS_BAD, queue=5, job_tag=0x55, index=9, table_id=40),
              dict(reason=ERR_TABLE_BAD, queue=1, job_tag=0xBEEF, table_id=63)]
    for event in events:
        await push_event(bench, event, SRC_UPD)
    for _ in range(8):
        await FallingEdge(dut.i_clk)
    for event in events:
        head1, _ = await bench.read(REG_ELOG_HEAD1)
        want = 1 << 31 | event.get("row_bag", 0) << 22 | event["table_id"] << 16 | event.get("bag", 0)
        assert head1 == want, f"ELOG_HEAD1 {head1:#x} for {event}, expected {want:#x}"
        assert await bench.write(REG_ELOG_POP, 0) == RESP_OKAY
        for _ in range(4):
            await FallingEdge(dut.i_clk)
    for reason in (ERR_ROWS_BAD, ERR_TABLE_BAD):
        count, _ = await bench.read(REG_ERR_COUNT + 4 * reason)
        assert count == 1, f"ERR_COUNT[{reason}] {count}"

    # RAM 9 counts on its own port, and its counters clear on a write
    ECC_COUNT.check_port(dut.i_ecc_count, NUM_RAMS)
    singles, doubles = rng.randint(2, 6), rng.randint(1, 4)
    for cycle in range(max(singles, doubles)):
        count = ECC_COUNT.pack(single=int(cycle < singles), double=int(cycle < doubles))
        dut.i_ecc_count.value = count << (ECC_COUNT.width * RAM_UPD)
        await FallingEdge(dut.i_clk)
    dut.i_ecc_count.value = 0
    await FallingEdge(dut.i_clk)
    single, double = await ecc_counts(bench, RAM_UPD)
    assert (single, double) == (singles, doubles), f"ECC counts of RAM 9 {single}, {double}"
    for ram in range(NUM_RAMS - 1):
        assert (await bench.read(REG_ECC_COUNT + 8 * ram))[0] == 0, f"RAM {ram} counted RAM 9's words"
    assert await bench.write(REG_ECC_COUNT + 8 * RAM_UPD + 4, 0) == RESP_OKAY
    assert (await bench.read(REG_ECC_COUNT + 8 * RAM_UPD + 4))[0] == 0
    assert (await bench.read(REG_ECC_COUNT + 8 * RAM_UPD))[0] == singles

    # ECC_INJECT arms RAM 9 alone, reads back, and a RAM number past 9 arms nothing
    ECC_INJECT.check_port(dut.o_ecc_inject)
    bit = 2 * rng.randrange(14)
    assert await bench.write(REG_ECC_INJECT, 1 << 31 | bit << 16 | 1 << 8 | RAM_UPD) == RESP_OKAY
    inject = ECC_INJECT.unpack(dut.o_ecc_inject.value.to_unsigned())
    assert inject == dict(arm=1 << RAM_UPD, double=1, bit_pos=bit), f"ECC_INJECT of RAM 9: {inject}"
    value, _ = await bench.read(REG_ECC_INJECT)
    assert value == 1 << 31 | bit << 16 | 1 << 8 | RAM_UPD, f"ECC_INJECT reads {value:#x}"
    assert await bench.write(REG_ECC_INJECT, 1 << 31 | NUM_RAMS) == RESP_OKAY
    assert ECC_INJECT.unpack(dut.o_ecc_inject.value.to_unsigned())["arm"] == 0


RAM_DESC, RAM_ERRLOG = 0, 1
SRC_QMGR = 0


async def push_event(bench, event, source=SRC_QMGR):
    """Hand one error event to the log on the given source and wait for its handshake."""
    dut = bench.dut
    dut.i_err_event.value = ERR_EVENT.pack(**event) << (ERR_EVENT.width * source)
    dut.i_err_valid.value = 1 << source
    while True:
        await RisingEdge(dut.i_clk)
        taken = dut.o_err_ready.value.to_unsigned() >> source & 1
        await FallingEdge(dut.i_clk)
        if taken:
            break
    dut.i_err_valid.value = 0


async def ecc_counts(bench, ram):
    single, _ = await bench.read(REG_ECC_COUNT + 8 * ram)
    double, _ = await bench.read(REG_ECC_COUNT + 8 * ram + 4)
    return single, double


@cocotb.test()
async def ecc_inject_bit_past_word(dut):
    """ECC_INJECT of RAMs 0 and 1 with BIT values whose low bits lie past the word: the write takes the arming,
    and nothing is flipped or counted. A BIT whose low bits address the word flips that bit."""
    bench = await start(dut)
    desc = dict(base=0x20000, last_row=100, stride=64, dim=16, fmt=FMT_FP32)
    await stage_table(bench, desc)

    # The descriptor word has 117 bits and the record word 119, each addressed by the low 7 bits of BIT
    cases = [(2047, 0, 0), (2046, 1, 0), (127, 0, 0), (120, 0, 0), (128 + 4, 0, 1)]
    for bit, double, corrected in cases:
        # Descriptor RAM: commit, then look the table up
        table = bit % 64
        assert await bench.write(REG_ECC_INJECT, 1 << 31 | bit << 16 | double << 8 | RAM_DESC) == RESP_OKAY
        assert await bench.write(REG_TD_COMMIT, table) == RESP_OKAY
        for _ in range(4):
            await FallingEdge(dut.i_clk)
        value, _ = await bench.read(REG_ECC_INJECT)
        assert value >> 31 == 0, f"RAM 0, BIT {bit}: ECC_INJECT still armed ({value:#x})"
        rsp = await lookup(bench, table)
        assert rsp["ok"] == 1, f"RAM 0, BIT {bit}: lookup {rsp}"
        single, double_count = await ecc_counts(bench, RAM_DESC)
        assert (single > 0, double_count) == (corrected > 0, 0), f"RAM 0, BIT {bit}: counts {single}, {double_count}"
        assert await bench.write(REG_ECC_COUNT + 8 * RAM_DESC, 0) == RESP_OKAY
        assert await bench.write(REG_TD_COMMIT, table) == RESP_OKAY

        # Error log RAM: one record, read and popped
        assert await bench.write(REG_ECC_INJECT, 1 << 31 | bit << 16 | double << 8 | RAM_ERRLOG) == RESP_OKAY
        await push_event(bench, dict(reason=ERR_ROWS_BAD, queue=2, job_tag=bit, index=5, table_id=table))
        for _ in range(8):
            await FallingEdge(dut.i_clk)
        value, _ = await bench.read(REG_ECC_INJECT)
        assert value >> 31 == 0, f"RAM 1, BIT {bit}: ECC_INJECT still armed ({value:#x})"
        head1, _ = await bench.read(REG_ELOG_HEAD1)
        assert head1 == 1 << 31 | table << 16, f"RAM 1, BIT {bit}: ELOG_HEAD1 {head1:#x}"
        assert await bench.write(REG_ELOG_POP, 0) == RESP_OKAY
        for _ in range(4):
            await FallingEdge(dut.i_clk)
        single, double_count = await ecc_counts(bench, RAM_ERRLOG)
        assert (single > 0, double_count) == (corrected > 0, 0), f"RAM 1, BIT {bit}: counts {single}, {double_count}"
        assert await bench.write(REG_ECC_COUNT + 8 * RAM_ERRLOG, 0) == RESP_OKAY
