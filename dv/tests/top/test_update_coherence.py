"""Cache coherence around UPDATE jobs: new gradients between two UPDATEs, and trained rows read after each."""

import cocotb

from nh_model import Fmt, TableDesc
from nhtb.common import tag_counter
from nhtb.env import Env
from nhtb.update import Trainer

SECTOR = 64

# (D, STRIDE, table base past a sector boundary, GRAD past one, GRAD_STRIDE, rows, gradient rows)
SHAPES = [
    (13, 56, 36, 20, 52, 40, 12),
    (30, 132, 4, 60, 128, 30, 9),
]


def region_ends(table, grad, grad_stride, grad_rows):
    """Both ends of the trained rows and of the gradients, as byte offsets into their sectors."""
    end = table.base + table.last_row * table.stride + 4 * table.dim + 4
    return [table.base % SECTOR, end % SECTOR, grad % SECTOR, (grad + grad_rows * grad_stride) % SECTOR]


async def shape_case(env, trainer, tags, number, shape):
    """Two UPDATEs of one table with new gradients written between them.

    A forward job first caches the trained rows at both ends of the table and every gradient row (through a
    table laid over the gradients), so both walks must clear lines that lie only partly in their ranges.
    """
    dut = env.dut
    dim, stride, table_offset, grad_offset, grad_stride, rows, grad_rows = shape
    table = await trainer.table(number, rows, dim, stride=stride, offset=table_offset)
    grad, _ = trainer.gradients(grad_rows, dim, stride=grad_stride, offset=grad_offset)
    view = TableDesc(base=grad, last_row=grad_rows - 1, stride=grad_stride, dim=dim, fmt=Fmt.FP32)
    await env.write_table(number + 1, view)
    ends = region_ends(table, grad, grad_stride, grad_rows)
    if any(offset == 0 for offset in ends):
        env.fail(f"shape {shape}: a region end lies on a sector boundary ({ends})")
    dut._log.info(f"D = {dim}: table from {table.base:#x}, gradients from {grad:#x}, region ends at sector "
                  f"offsets {ends}")
    last = rows - 1
    edge_rows = [[0], [1], [last - 1], [last]]
    grad_bags = [[c] for c in range(grad_rows)]

    await env.submit(1, env.make_job(number, edge_rows, next(tags), dest=1))
    await env.submit(1, env.make_job(number + 1, grad_bags, next(tags), dest=1))
    await env.check()

    for step in range(2):
        if step:
            # The host writes new gradients over the old ones, which the cache still holds
            env.mem.write(grad, b"".join(env.random_row(Fmt.FP32, dim) + bytes(grad_stride - 4 * dim)
                                         for _ in range(grad_rows)))
        chosen = sorted({0, last} | set(env.rng.sample(range(1, last), rows // 2)))
        contributions = [[0, grad_rows - 1]] + [[env.rng.randrange(grad_rows)] for _ in chosen[1:-1]] \
            + [[grad_rows - 1, env.rng.randrange(grad_rows), 0]]
        desc = trainer.make_update(number, chosen, contributions, (grad, grad_stride, grad_rows), next(tags),
                                   weights=True if step else None)
        await trainer.submit(0, desc)
        await env.check()
        # After the record every lookup sees the new rows, and the gradients as the UPDATE read them
        await env.submit(1, env.make_job(number, edge_rows + [chosen], next(tags), dest=1))
        await env.submit(1, env.make_job(number + 1, grad_bags, next(tags), dest=1))
        await env.check()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_update_new_gradients_unaligned(dut):
    """Two UPDATEs in a row with new gradients written between them, at GRAD, table base and table end that are
    multiples of 4 but not of 64: the second reads the new gradients, and a forward job after each completion
    reads the new rows at both ends of the table."""
    env = await Env.create(dut, seed=421, max_cycles=200_000)
    for queue in (0, 1):
        await env.setup_queue(queue)
    await env.count_lookups()
    trainer = Trainer(env)
    tags = tag_counter(0x6100)
    for number, shape in zip((20, 22), SHAPES):
        await shape_case(env, trainer, tags, number, shape)
    await env.finish()
    trainer.check_tables()
