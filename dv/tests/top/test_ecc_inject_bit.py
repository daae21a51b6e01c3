"""Top-level tests of ECC_INJECT with a BIT whose low bits lie past the stored word of the armed RAM."""

import cocotb

from nh_model import JobDesc, Ram
from nhtb import regs
from nhtb.common import tag_counter
from nhtb.env import Env
from nhtb.update import Trainer

# BIT is 11 bits wide. Whatever width a RAM's word has, below 2,048 and not a
# power of two or one less, the low bits of 2047 and of 2046 that address it
# lie past it, so neither the single flip of 2047 nor the double flip of 2046
# and 2047 may change a bit.
SETTINGS = [(2047, False), (2046, True)]
TABLE = 0
INVALID_TABLE = 40
CACHED_ROW = 5
CACHE_RAMS = (Ram.TAG, Ram.LRU, Ram.DATA)


async def traffic(env, trainer, ram, tags, grad):
    """The job or command that writes a word of the RAM and reads it back."""
    table = env.tables[TABLE]
    if ram == Ram.DESC:
        await env.write_table(TABLE, table)
        await env.submit(0, env.make_job(TABLE, [[1, 2], [3]], next(tags)))
    elif ram == Ram.ERRLOG:
        await env.submit(0, env.make_job(INVALID_TABLE, [[1]], next(tags), dest=1))
    elif ram in CACHE_RAMS:
        # A fill of the row's line writes the words, and the lookups after it read them
        await env.submit(0, env.make_job(TABLE, [[CACHED_ROW]], next(tags)))
        await env.wait_jobs()
        await env.submit(0, env.make_job(TABLE, [[CACHED_ROW], [CACHED_ROW, 7]], next(tags)))
    elif ram == Ram.UPD:
        await trainer.submit(0, trainer.make_update(TABLE + 1, [2, 5, 9], [[0], [1, 2], [3]], grad, next(tags)))
    else:
        await env.submit(0, env.make_job(TABLE, [[8, 9, 10], [11], [9, 12]], next(tags)))


async def ecc_counts(env):
    return [(await env.read(regs.ecc_single(ram)), await env.read(regs.ecc_double(ram))) for ram in Ram]


async def past_word_case(env, trainer, ram, bit, double, tags, grad):
    """One arm of the RAM with the BIT, its traffic, and the checks; returns the problems found."""
    if ram in CACHE_RAMS:
        start = env.tables[TABLE].row_address(CACHED_ROW)
        await env.submit(0, JobDesc(opcode=2, tag=next(tags), inv_start=start, inv_end=start + 64))
        await env.check()
    before = await ecc_counts(env)
    await env.write(regs.ECC_INJECT, ram | (int(double) << 8) | (bit << 16) | (1 << 31))
    await traffic(env, trainer, ram, tags, grad)
    await env.wait_jobs()
    after = await ecc_counts(env)
    problems = []
    for number, ((single0, double0), (single1, double1)) in enumerate(zip(before, after)):
        if (single1, double1) != (single0, double0):
            problems.append(f"ECC_SINGLE[{number}] +{single1 - single0}, ECC_DOUBLE[{number}] +{double1 - double0}")
        # The counts are checked here, so the environment's check takes them as they are
        env.expected_ecc[number] = (single1, double1, double1)
        env.exact_single.add(number)
    armed = await env.read(regs.ECC_INJECT) >> 31
    if armed:
        problems.append("ARM still set after the traffic that writes the RAM")
        await env.write(regs.ECC_INJECT, 0)
    try:
        await env.check()
    except AssertionError as error:
        env.failures.clear()
        problems.append(str(error))
    env.dut._log.info(f"RAM {ram.name}, BIT {bit}{' with DOUBLE' if double else ''}: "
                      f"{'; '.join(problems) if problems else 'nothing flipped or counted'}")
    return problems


async def run_rams(dut, seed, rams):
    env = await Env.create(dut, seed=seed, max_cycles=150_000)
    await env.setup_queue(0)
    trainer = Trainer(env)
    await env.write_table(TABLE, env.new_table(32, 16, 0))
    await trainer.table(TABLE + 1, 16, 8)
    address, stride = trainer.gradients(4, 8)
    grad = (address, stride, 4)
    env.hbm.set_latency(20)
    tags = tag_counter(seed << 8)
    failures = []
    for ram in rams:
        for bit, double in SETTINGS:
            problems = await past_word_case(env, trainer, ram, bit, double, tags, grad)
            if problems:
                failures.append(f"RAM {ram.name} BIT {bit}{' DOUBLE' if double else ''}: {problems[0]}")
    await env.finish()
    if failures:
        env.fail(f"{len(failures)} of {len(SETTINGS) * len(rams)} cases flipped or counted: " + "; ".join(failures))
    trainer.check_tables()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_ecc_inject_bit_past_descriptor_word(dut):
    """BIT 2047, and 2046 with DOUBLE, armed for the descriptor RAM, then a commit and a job of the table:
    nothing flipped or counted, ARM cleared and the job exact."""
    await run_rams(dut, 95, [Ram.DESC])


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_ecc_inject_bit_past_log_word(dut):
    """The same for the error log RAM, then a job rejected with TABLE_INVALID whose record is read back."""
    await run_rams(dut, 96, [Ram.ERRLOG])


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_ecc_inject_bit_past_word(dut):
    """The same for RAMs 2 to 9, each followed by a job or UPDATE that writes and reads it."""
    await run_rams(dut, 97, [ram for ram in Ram if ram not in (Ram.DESC, Ram.ERRLOG)])
