"""Engine resources seen through the bench-top probes: every one free once the ports are idle."""

from cocotb.triggers import ClockCycles

ROB_SLOTS = 512

# Probe name and its value when the engine holds nothing
IDLE_PROBES = {
    "probe_rob_free": ROB_SLOTS,
    "probe_mshr_busy": 0,
    "probe_read_ids_busy": 0,
    "probe_ctrl_reads_busy": 0,
    "probe_ctrl_writes_busy": 0,
    "probe_out_writes_busy": 0,
    "probe_job_slots_busy": 0,
}

# Valid outputs of every master, which are low once nothing waits to go out
VALID_OUTPUTS = ("m_ctrl_arvalid", "m_ctrl_awvalid", "m_ctrl_wvalid", "m_rd0_arvalid", "m_rd1_arvalid",
                 "m_out_awvalid", "m_out_wvalid", "m_axis_tvalid")


def read_probes(env):
    """{name: value} of every probe; a probe that is missing or not a number fails the test."""
    values = {}
    for name in IDLE_PROBES:
        signal = getattr(env.dut, name, None)
        if signal is None:
            env.fail(f"the bench top has no {name}, so resources cannot be checked")
        value = signal.value
        if not value.is_resolvable:
            env.fail(f"{name} reads {value}, not a number")
        values[name] = int(value)
    return values


def busy_ports(env):
    """What is still under way at the ports, as a list of short descriptions (empty when idle)."""
    dut = env.dut
    busy = [name for name in VALID_OUTPUTS if int(getattr(dut, name).value)]
    rows = env.hbm.outstanding()
    if rows:
        busy.append(f"{rows} row reads outstanding")
    for name, slave, channel in (("control read", env.ctrl_read, env.ctrl_read.r_channel),
                                 ("control write", env.ctrl_write, env.ctrl_write.b_channel),
                                 ("output write", env.out_write, env.out_write.b_channel)):
        if slave.responder.waiting or not channel.idle():
            busy.append(f"{name} responses waiting")
    if env._ctrl_releases:
        busy.append("control reads waiting to be released")
    jobs = env.scoreboard.waiting()
    if jobs:
        busy.append(f"{len(jobs)} jobs without a completion record")
    return busy


async def wait_ports_idle(env, max_cycles=200_000, poll=16):
    start = env.cycle
    while True:
        busy = busy_ports(env)
        if not busy:
            return
        if env.cycle - start > max_cycles:
            env.fail(f"ports not idle within {max_cycles} cycles: {', '.join(busy)}")
        await env.consume_records()
        await ClockCycles(env.dut.clk, poll)


async def check_idle_resources(env, max_cycles=200_000, settle=512):
    """Wait until the ports are idle, then require every probe at its idle value within settle cycles.

    A resource is released a few cycles after the transfer that ends its use,
    so the probes get settle cycles after the last transfer. The test fails
    naming every probe that is still off.
    """
    await wait_ports_idle(env, max_cycles)
    start = env.cycle
    while True:
        values = read_probes(env)
        off = {name: value for name, value in values.items() if value != IDLE_PROBES[name]}
        if not off:
            env.dut._log.info(f"resources free at cycle {env.cycle}, {env.cycle - start} cycles after the ports "
                              f"were idle")
            return values
        if env.cycle - start > settle:
            busy = busy_ports(env)
            env.fail("resources not free with the ports idle: "
                     + ", ".join(f"{name} {value} (idle {IDLE_PROBES[name]})" for name, value in off.items())
                     + (f"; ports: {', '.join(busy)}" if busy else ""))
        await ClockCycles(env.dut.clk, 4)
