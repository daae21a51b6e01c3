"""Counters for the throughput tests: cycles, lane beats and stalls at each unit boundary."""

# Channels of nh_tb_stall_count in the bench top, lowest first
STALL_CHANNELS = [
    "out stream", "out write data", "fin to out", "red to fin", "deq to red", "agen meta to deq",
    "rob write 0", "rob write 1", "rob write 2", "rob write 3",
    "mshr fill write 0", "mshr fill write 1", "mshr fill 0", "mshr fill 1",
    "read port 0 AR", "read port 1 AR", "mshr tag op 0", "mshr tag op 1",
    "cache hit 0", "cache hit 1", "agen meta", "agen to cache 0", "agen to cache 1",
    "csr to agen", "csr control read", "qmgr to csr",
]


def _words(value, count):
    return [(value >> (32 * k)) & 0xFFFF_FFFF for k in range(count)]


class Snapshot:
    def __init__(self, env):
        dut = env.dut
        count = len(STALL_CHANNELS)
        self.cycle = env.cycle
        self.transfers = _words(int(dut.stall_transfers.value), count)
        self.stalls = _words(int(dut.stall_stalls.value), count)
        self.lanes_busy = int(dut.lanes_busy.value)


def report(env, start, end):
    """Log transfers and valid-without-ready cycles per boundary between two snapshots."""
    cycles = end.cycle - start.cycle
    env.dut._log.info(f"boundary counts over {cycles} cycles (transfers, cycles valid without ready)")
    for number, name in enumerate(STALL_CHANNELS):
        transfers = (end.transfers[number] - start.transfers[number]) & 0xFFFF_FFFF
        stalls = (end.stalls[number] - start.stalls[number]) & 0xFFFF_FFFF
        env.dut._log.info(f"  {name:<20} {transfers:>8} {stalls:>8}")


def perf_line(name, value, target, detail):
    """The fixed line a throughput test logs: PERF <name> <value>% target <target>% (<detail>)."""
    return f"PERF {name} {100 * value:.1f}% target {100 * target:.0f}% ({detail})"


async def lane_occupancy(env, table_number, bags, dim, tags, name, test):
    """Lane occupancy of one stream job over bags that all hit, from its doorbell to its completion record.

    A first run of the same bags warms the cache. Returns the occupancy and fails the test if the measured
    run read memory.
    """
    await env.submit(0, env.make_job(table_number, bags, next(tags), dest=1))
    await env.check(max_cycles=200_000)
    reads = len(env.hbm.log)
    env.doorbell_cycles.clear()
    start = Snapshot(env)
    job = await env.submit(0, env.make_job(table_number, bags, next(tags), dest=1))
    await env.wait_jobs(max_cycles=200_000)
    end = Snapshot(env)
    cycles = job.record_cycle - env.doorbell_cycles[0]

    # Each row takes dim / 32 beats of all 32 lanes
    beats = sum(len(bag) for bag in bags) * dim // 32
    occupancy = beats / cycles
    counted = (end.lanes_busy - start.lanes_busy) / 32 / cycles
    env.dut._log.info(perf_line(
        name, occupancy, 0.85,
        f"{beats} beats of 32 lanes in {cycles} cycles from the first doorbell to the last completion, "
        f"{100 * counted:.1f}% counted at the reducer input, {test}"))
    report(env, start, end)
    await env.finish()
    if len(env.hbm.log) != reads:
        env.fail(f"the measured run was not all hits: {len(env.hbm.log) - reads} reads")
    return occupancy
