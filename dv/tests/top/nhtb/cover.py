"""Delta cover points, raised on nh_tb_top's delta_cover once a job has matched the model."""

from cocotb.triggers import RisingEdge

from nh_model import Reason, Status

# Bit of each point on delta_cover, as in nh_tb_delta_cover
DELTA_POINTS = [
    "cp_delta_code8_idx32", "cp_delta_code8_idx64", "cp_delta_code16_idx32", "cp_delta_code16_idx64",
    "cp_delta_code32_idx32", "cp_delta_code32_idx64", "cp_delta_row_skipped", "cp_delta_row_poisoned",
    "cp_delta_wrap", "cp_delta_base_slverr", "cp_delta_base_decerr", "cp_delta_base_timeout",
    "cp_delta_base_double",
]
CODE_BITS = {0: 8, 1: 16, 2: 32}


def _wraps(env, desc, offsets):
    """Whether a bag's running sum leaves 0 to 2^32 - 1 before it is taken modulo 2^32."""
    size = desc.code_bytes
    for bag in range(desc.bags):
        start, end = offsets[bag], offsets[bag + 1]
        if end == start:
            continue
        row = int.from_bytes(env.mem.read(desc.bases + 4 * bag, 4), "little")
        data = env.mem.read(desc.indices + start * size, (end - start) * size)
        for position in range(end - start):
            row += int.from_bytes(data[position * size:(position + 1) * size], "little", signed=True)
            if not 0 <= row < 1 << 32:
                return True
    return False


def delta_points(env, job):
    """Points a checked job reaches: those it names itself and those its descriptor and results show."""
    desc = job.desc
    if desc.opcode != 1 or not desc.delta or job.record is None:
        return set()
    points = set(getattr(job, "cover_points", ()))
    if not job.ended_early:
        points.clear()
    result = job.results[0]
    if job.ended_early or job.record.status not in (Status.OK, Status.ERROR) or not result.offsets:
        return points
    points.add(f"cp_delta_code{CODE_BITS[desc.code_w]}_idx{64 if desc.idx64 else 32}")
    if job.record.skipped:
        points.add("cp_delta_row_skipped")
    if any(bag.causes and bag.causes[0][0] == Reason.INDEX_OOR for bag in result.bags):
        points.add("cp_delta_row_poisoned")
    if _wraps(env, desc, result.offsets):
        points.add("cp_delta_wrap")
    return points


async def raise_points(env, jobs):
    """Pulse delta_cover for one cycle with every point the checked jobs reach."""
    signal = getattr(env.dut, "delta_cover", None)
    if signal is None:
        return
    mask = 0
    for job in jobs:
        for name in delta_points(env, job):
            mask |= 1 << DELTA_POINTS.index(name)
    if mask:
        signal.value = mask
        await RisingEdge(env.dut.clk)
        signal.value = 0
