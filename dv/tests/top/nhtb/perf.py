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
