"""UPDATE jobs: trained tables, gradient matrices, the job's arrays and the check of the rows written."""

import numpy as np

from nh_model import Fmt, JobModel, SparseMemory, TableDesc, UpdateDesc

# Learning rate 0.01 and EPS 1e-8
LR = 0x3C23D70A
EPS = 0x322BCC77
# Pad bytes of trained rows past the momentum word, which no row write may touch
PAD = 0x5A


class OverlayMemory:
    """The bench memory with the rows that submitted UPDATEs will write laid over it.

    Expectations of jobs rung after an UPDATE are taken from here, since the
    engine has not written the rows yet when Python computes them.
    """

    def __init__(self, base):
        self.base = base
        self.data = SparseMemory()
        self.mask = SparseMemory()
        self.written = False

    def read(self, address, length, **kwargs):
        below = self.base.read(address, length)
        if not self.written:
            return below
        mask = np.frombuffer(self.mask.read(address, length), dtype=np.uint8)
        if not mask.any():
            return below
        over = np.frombuffer(self.data.read(address, length), dtype=np.uint8)
        return np.where(mask != 0, over, np.frombuffer(below, dtype=np.uint8)).tobytes()

    def write(self, address, data, **kwargs):
        self.written = True
        self.data.write(address, data)
        self.mask.write(address, bytes([1]) * len(data))


def random_momentum(rng):
    """A positive FP32 momentum of mixed exponents, or zero now and then."""
    if rng.random() < 0.1:
        return 0
    return (rng.randint(110, 135) << 23) | rng.getrandbits(23)


class Trainer:
    """Builds UPDATE jobs and their expectations on a bench environment."""

    def __init__(self, env):
        self.env = env
        self.memory = OverlayMemory(env.mem)
        env.model.memory = self.memory
        env.ecc_rams = 10
        # Trained tables by number, checked whole by check_tables
        self.trained = {}
        self.updates = []

    # Memory

    async def table(self, number, rows, dim, stride=None, base=None, align=64, offset=0, momentum=None,
                    commit=True):
        """Commit an FP32 trained table: random elements, a momentum word per row and pad bytes past it."""
        env = self.env
        stride = stride or 4 * dim + 4
        if base is None:
            base = env.alloc(rows * stride, align, offset)
        pad = bytes([PAD]) * (stride - 4 * dim - 4)
        data = bytearray()
        for _ in range(rows):
            value = random_momentum(env.rng) if momentum is None else momentum
            data += env.random_row(Fmt.FP32, dim) + value.to_bytes(4, "little") + pad
        env.mem.write(base, bytes(data))
        table = TableDesc(base=base, last_row=rows - 1, stride=stride, dim=dim, fmt=Fmt.FP32)
        if commit:
            await env.write_table(number, table)
        self.trained[number] = table
        return table

    def gradients(self, rows, dim, stride=None, offset=0):
        """A gradient matrix of random FP32 rows; returns (address, stride)."""
        env = self.env
        stride = stride or 4 * dim
        address = env.alloc(max(rows, 1) * stride, 64, offset)
        pad = bytes(stride - 4 * dim)
        env.mem.write(address, b"".join(env.random_row(Fmt.FP32, dim) + pad for _ in range(rows)))
        return address, stride

    def write_array(self, values, size, offset=None):
        env = self.env
        if offset is None:
            offset = env.rng.choice([0, size, 32])
        address = env.alloc(size * max(len(values), 1), 64, offset)
        mask = (1 << 8 * size) - 1
        env.mem.write(address, b"".join((v & mask).to_bytes(size, "little") for v in values))
        return address

    def make_update(self, table_number, rows, contributions, grad, tag, weights=None, idx64=0, skip=0,
                    lr=LR, eps=EPS, offsets=None, **fields):
        """An UPDATE of the listed rows, entry u taking contributions[u] (gradient row numbers).

        grad is (address, stride, rows) of the gradient matrix. weights True draws a random weight per
        contribution, a list gives them. offsets replaces the ones the contributions give.
        """
        env = self.env
        size = 8 if idx64 else 4
        if offsets is None:
            offsets = [0]
            for contribution in contributions:
                offsets.append(offsets[-1] + len(contribution))
        flat = [c for contribution in contributions for c in contribution]
        address, stride, count = grad
        desc = UpdateDesc(table=table_number, idx64=idx64, skip=skip, tag=tag, entries=len(rows),
                          offsets=self.write_array(offsets, size), contrib=self.write_array(flat, size),
                          rows=self.write_array(rows, size), grad=address, grad_stride=stride, grad_rows=count,
                          lr=lr, eps=eps)
        if weights is not None:
            values = weights if isinstance(weights, list) else [
                ((env.rng.getrandbits(1) << 31) | (env.rng.randint(120, 128) << 23) | env.rng.getrandbits(23))
                for _ in flat]
            desc.pool = 1
            desc.has_weights = 1
            desc.weights = self.write_array(values, 4, env.rng.choice([0, 4, 32]))
        for name, value in fields.items():
            setattr(desc, name, value)
        return desc

    # Jobs

    def expect(self, queue, desc, write_failures=None):
        """The model's result for an UPDATE dispatched after every job submitted so far."""
        env = self.env
        result = env.model.run(desc, queue, env.tables.get(desc.table), write_failures=write_failures)
        result.apply(self.memory)
        return result

    async def submit(self, queue, desc, write_failures=None, ring=True, early=None):
        result = self.expect(queue, desc, write_failures)
        job = await self.env.submit(queue, desc, results=[result], early=early, ring=ring)
        self.updates.append(job)
        return job

    async def submit_either(self, queue, desc, faults):
        """An UPDATE that may meet any one of several sets of uncorrectable words, each a map of entry to places as
        JobModel.failed_entries takes it. Every choice must leave the same rows written."""
        env = self.env
        results = []
        for failed in faults:
            env.model.failed_entries = failed
            results.append(env.model.run(desc, queue, env.tables.get(desc.table)))
        env.model.failed_entries = {}
        if any(result.writes != results[0].writes for result in results):
            env.fail("the choices of uncorrectable words write different rows")
        results[0].apply(self.memory)
        job = await env.submit(queue, desc, results=results)
        self.updates.append(job)
        return job

    def resync(self):
        """Take the bench memory as it is, once an UPDATE that ended early has been checked, since the rows it
        did not write are laid over memory as if it had. Every UPDATE submitted must have completed."""
        self.memory = OverlayMemory(self.env.mem)
        self.env.model.memory = self.memory
        for table in self.trained.values():
            self.env.model.invalidate_range(table.base, table.base + (table.last_row + 1) * table.stride)

    def old_and_new(self, queue, desc):
        """Results of a forward job that reads trained rows while an UPDATE runs: from the rows before every
        UPDATE submitted and from the rows after them. Bags of one row of one sector each take one or the
        other."""
        env = self.env
        table = env.tables.get(desc.table)
        old = JobModel(env.mem).run(desc, queue, table)
        new = JobModel(self.memory).run(desc, queue, table)
        return [new, old]

    def check_tables(self):
        """Every trained table's region in memory against the model: rows written as expected, the rest
        untouched. Call once every UPDATE has completed."""
        problems = []
        for number, table in self.trained.items():
            start = table.base
            end = table.base + (table.last_row + 1) * table.stride
            seen = np.frombuffer(self.env.mem.read(start, end - start), dtype=np.uint8)
            want = np.frombuffer(self.memory.read(start, end - start), dtype=np.uint8)
            differ = np.nonzero(seen != want)[0]
            if len(differ):
                first = int(differ[0])
                row, offset = divmod(first, table.stride)
                problems.append(f"table {number}: {len(differ)} bytes differ from the model, first row {row} byte "
                                f"{offset}: seen {bytes(seen[first:first + 8]).hex()}, expected "
                                f"{bytes(want[first:first + 8]).hex()}")
        if problems:
            for problem in problems:
                self.env.dut._log.error(problem)
            self.env.fail(problems[0])
