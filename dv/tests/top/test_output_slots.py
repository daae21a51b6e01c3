"""Top-level test of how many output write bursts the engine keeps outstanding."""

import cocotb
from cocotb.triggers import RisingEdge

from nh_model import Fmt
from nhtb.ctrl import Fault
from nhtb.env import Env
from nhtb.resources import check_idle_resources

OUT_WRITE_SLOTS = 32
ROWS = 96
DIM = 16
OUT_STRIDE = 128
# Longer than the engine takes to send 32 one-beat rows, and far below the
# output watchdog's default
RESPONSE_DELAY = 400


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_output_writes_outstanding(dut):
    """Every write response held 400 cycles: the output master fills all 32 write slots, and every row is right."""
    env = await Env.create(dut, seed=71, max_cycles=100_000)
    await env.setup_queue(1)
    await env.write_table(0, env.new_table(32, DIM, Fmt.FP32))

    # One-index bags of 64-byte rows at a 128-byte stride, one burst each
    bags = [[env.rng.randrange(32)] for _ in range(ROWS)]
    desc = env.make_job(0, bags, 0x0510, out_stride=OUT_STRIDE, out_base=env.alloc(ROWS * OUT_STRIDE, 64))
    env.out_write.faults.append(Fault(start=desc.out_base, end=desc.out_base + ROWS * OUT_STRIDE,
                                      delay=RESPONSE_DELAY, uses=ROWS))

    peak = 0

    async def watch():
        nonlocal peak
        while True:
            await RisingEdge(dut.clk)
            peak = max(peak, int(dut.probe_out_writes_busy.value))

    watcher = cocotb.start_soon(watch())
    await env.submit(1, desc)
    await env.wait_jobs()
    watcher.cancel()

    dut._log.info(f"{peak} output write bursts outstanding at most, {len(env.out_write.faulted)} delayed")
    if peak != OUT_WRITE_SLOTS:
        env.fail(f"at most {peak} output write bursts outstanding, expected all {OUT_WRITE_SLOTS} slots in use")
    if len(env.out_write.faulted) != ROWS:
        env.fail(f"{len(env.out_write.faulted)} output writes were delayed, expected {ROWS}")
    await env.finish()
    await check_idle_resources(env)
