"""Matches every output and completion record to its queue and job, and compares it with the model."""

from collections import Counter
from dataclasses import dataclass, field

from cocotb.utils import get_time_from_sim_steps

import bisect

import numpy as np

from nh_model import CompletionRecord, EarlyEnd, Opcode, Reason, check_early_end, poison_row, tuser_unpack

BEAT = 64


@dataclass
class Expect:
    queue: int
    sequence: int
    # Model results that are all acceptable; most jobs have exactly one
    results: list
    # EarlyEnd when the job may end early, as for an abort or a lost control read
    early: EarlyEnd = None
    # Least bag that can have been the first open one, once an early end was checked
    first_open: int = 0
    record: CompletionRecord = None
    record_time: float = None
    record_cycle: int = None
    record_raw: bytes = b""
    packets: list = field(default_factory=list)
    writes: list = field(default_factory=list)
    bresp_times: list = field(default_factory=list)
    late_bresp_times: list = field(default_factory=list)
    checked: bool = False
    dropped: bool = False
    ended_early: bool = False
    # The model result the outputs and record matched, if one did
    matched: object = None
    # Each bag may match any of the results, as a forward job that reads rows an UPDATE writes meanwhile
    any_bag_result: bool = False

    @property
    def desc(self):
        return self.results[0].desc

    @property
    def label(self):
        return f"queue {self.queue} job {self.sequence} (tag {self.desc.tag:#x})"


@dataclass
class Packet:
    time: float
    tuser: int
    data: bytes
    keeps: list
    problems: list


class Scoreboard:
    def __init__(self, env):
        self.env = env
        self.jobs = {q: [] for q in range(8)}
        self.cpl_rings = {}
        self.records_seen = {q: 0 for q in range(8)}
        self.packets = {q: [] for q in range(8)}
        self.regions = []
        self.problems = []
        # Output bursts, by address, whose write response comes after the watchdog retired them
        self.retired_writes = set()
        # Per queue, a job list and the position before which none of its jobs waits for a record
        self._waiting_from = {}
        # [start, end) of a trained table's rows and the UPDATEs on it in dispatch order
        self.update_regions = []

    # Expectations

    def expect(self, queue, results, early=None):
        if isinstance(early, tuple):
            status, reason = early
            early = EarlyEnd(status, reason, "abort" if reason == Reason.ABORTED else "bag")
        job = Expect(queue, len(self.jobs[queue]), list(results), early)
        self.jobs[queue].append(job)
        desc = job.desc
        if desc.opcode == Opcode.UPDATE and results[0].writes:
            start, end = results[0].region()
            for region in self.update_regions:
                if region[:2] == (start, end):
                    region[2].append(job)
                    break
            else:
                self.update_regions.append((start, end, [job]))
        if desc.opcode == 1 and desc.dest == 0:
            start, end = results[0].output_region()
            if end > start:
                self.regions.append((start - start % BEAT, end, job))
        return job

    def waiting(self):
        return [job for queue in self.jobs for job in self.jobs[queue][self._first_waiting(queue):]
                if job.record is None and not job.dropped]

    def _first_waiting(self, queue):
        """Position of the queue's first job that waits for its record.

        We go on from where the last search stopped, because a job with a
        record or dropped never waits again, and the ring count test keeps
        2,048 completed jobs a batch. A new job list starts from the front.
        """
        jobs = self.jobs[queue]
        known, position = self._waiting_from.get(queue, (None, 0))
        if known is not jobs:
            position = 0
        while position < len(jobs) and (jobs[position].record is not None or jobs[position].dropped):
            position += 1
        self._waiting_from[queue] = (jobs, position)
        return position

    def set_cpl_ring(self, queue, base, log2_entries):
        self.cpl_rings[queue] = (base, log2_entries)

    def drop_waiting(self, queue):
        """Jobs of a queue that will never complete, after a queue reset dropped them."""
        for job in self.jobs[queue]:
            if job.record is None:
                job.dropped = True
        self.records_seen[queue] = 0

    # Observed traffic

    def on_ctrl_write(self, time, address, data):
        for queue, (base, log2) in self.cpl_rings.items():
            if base <= address < base + 32 * (1 << log2):
                self._on_record(queue, time, address - base, data)
                return
        self.problems.append(f"control write of {len(data)} bytes to {address:#x} outside every completion ring")

    def _on_record(self, queue, time, offset, data):
        if len(data) != 32 or offset % 32:
            self.problems.append(f"queue {queue}: completion write of {len(data)} bytes at ring offset {offset}")
            return
        seen = self.records_seen[queue]
        self.records_seen[queue] += 1
        slot = offset // 32
        _, log2 = self.cpl_rings[queue]
        if slot != seen % (1 << log2):
            self.problems.append(f"queue {queue}: record {seen} written to slot {slot}, not in ring order")
        position = self._first_waiting(queue)
        if position == len(self.jobs[queue]):
            self.problems.append(f"queue {queue}: completion record with no job waiting for one: {data.hex()}")
            return
        job = self.jobs[queue][position]
        job.record = CompletionRecord.decode(data)
        job.record_raw = data
        job.record_time = time
        job.record_cycle = self.env.cycle

    def _update_of(self, address):
        """The UPDATE that writes this address: of those on its table with no record yet, the first whose
        rows hold the address, else the first. One UPDATE runs at a time and writes its record after
        every row write's response."""
        for start, end, jobs in self.update_regions:
            if start <= address < end:
                waiting = [job for job in jobs if job.record is None and not job.dropped]
                for job in waiting:
                    writes = job.results[0].writes
                    place = bisect.bisect_right(writes, (address, b"\xff" * 8192)) - 1
                    if place >= 0 and writes[place][0] <= address < writes[place][0] + len(writes[place][1]):
                        return job
                return waiting[0] if waiting else jobs[-1]
        return None

    def on_out_write(self, time, address, data):
        job = self._update_of(address)
        if job is not None:
            job.writes.append((time, address, data))
            return
        for start, end, job in self.regions:
            if start <= address < end:
                job.writes.append((time, address, data))
                return
        self.problems.append(f"output write of {len(data)} bytes at {address:#x} outside every job's rows")

    def on_out_bresp(self, time, address):
        job = self._update_of(address)
        if job is not None:
            (job.late_bresp_times if address in self.retired_writes else job.bresp_times).append(time)
            return
        for start, end, job in self.regions:
            if start <= address < end:
                (job.late_bresp_times if address in self.retired_writes else job.bresp_times).append(time)
                return

    def on_packet(self, frame):
        data = bytes(frame.tdata)
        problems = []
        if len(data) % BEAT:
            problems.append(f"packet of {len(data)} bytes is not whole beats")
        tusers = set(frame.tuser)
        if len(tusers) != 1:
            problems.append(f"TUSER changes within a packet: {sorted(tusers)}")
        keeps = [sum(bit << k for k, bit in enumerate(frame.tkeep[beat * BEAT:(beat + 1) * BEAT]))
                 for beat in range(len(data) // BEAT)]
        tuser = frame.tuser[0]
        self.packets[tuser & 7].append(Packet(get_time_from_sim_steps(frame.sim_time_end, "ns"), tuser, data, keeps, problems))

    # Comparison

    def check(self, final):
        """Check every completed job not yet checked; with final, also what is left over."""
        problems = list(self.problems)
        self.problems.clear()
        for queue in range(8):
            previous = None
            for job in self.jobs[queue]:
                if job.dropped or job.record is None:
                    if final and not job.dropped:
                        problems.append(f"{job.label}: no completion record")
                    if job.record is None:
                        break
                    continue
                if not job.checked:
                    job.checked = True
                    problems += [f"{job.label}: {p}" for p in self._check_job(job)]
                    first = self._first_output(job)
                    if previous is not None and first is not None and previous.record_time is not None \
                            and first < self._last_output(previous, default=-1):
                        problems.append(f"{job.label}: output started before the previous job's outputs ended")
                previous = job
            if final:
                for packet in self.packets[queue]:
                    fields = tuser_unpack(packet.tuser)
                    problems.append(f"queue {queue}: packet of no job, tag {fields['tag']:#x} bag {fields['bag']}")
                self.packets[queue].clear()
        return problems

    @staticmethod
    def _first_output(job):
        times = [p.time for p in job.packets] + [t for t, _, _ in job.writes]
        return min(times) if times else None

    @staticmethod
    def _last_output(job, default=None):
        times = [p.time for p in job.packets] + [t for t, _, _ in job.writes]
        return max(times) if times else default

    def _check_job(self, job):
        record = job.record
        problems = []
        unused = record.unused_bits(job.record_raw)
        if any(unused) or record.reserved:
            problems.append(f"record bits outside the fields are set: {unused}, word 7 {record.reserved:#x}")
        if job.desc.opcode == Opcode.UPDATE:
            return problems + self._check_update(job)

        # Stream packets of this job, in bag order, matched by queue and tag
        if job.desc.dest == 1 and job.desc.opcode == 1:
            packets = self.packets[job.queue]
            while packets and tuser_unpack(packets[0].tuser)["tag"] == job.desc.tag:
                job.packets.append(packets.pop(0))
            for packet in job.packets:
                problems += packet.problems

        observed = self._observed_bags(job, problems)
        attempts = []
        for result in job.results:
            attempt = self._compare(job, result, record, observed)
            if not attempt:
                job.matched = result
                break
            attempts.append(attempt)
        else:
            problems += attempts[0]

        last = self._last_output(job)
        times = ([last] if last is not None else []) + job.bresp_times
        if times and job.record_time < max(times):
            problems.append("completion record written before the job's last output or write response")
        return problems

    def _observed_bags(self, job, problems):
        """(bag, poisoned, data, packet) of every output seen, in output order."""
        observed = []
        if job.desc.dest == 1:
            for packet in job.packets:
                fields = tuser_unpack(packet.tuser)
                size = BEAT * (len(packet.keeps) - 1) + bin(packet.keeps[-1]).count("1") if packet.keeps else 0
                observed.append((fields["bag"], bool(fields["poison"]), packet.data[:size], packet))
            return observed
        if not job.writes:
            return observed

        result = job.results[0]
        size, stride, base = result.out_row_bytes, job.desc.out_stride, job.desc.out_base
        written = Counter()
        for _, address, data in job.writes:
            for k in range(len(data)):
                written[address + k] += 1
        rows = {}
        for address in written:
            bag, offset = divmod(address - base, stride)
            if address < base or offset >= size:
                problems.append(f"byte {address:#x} outside the output rows was written")
                continue
            rows.setdefault(bag, set()).add(offset)
        twice = sorted(a for a, n in written.items() if n > 1)
        if twice:
            problems.append(f"{len(twice)} output bytes written more than once, first {twice[0]:#x}")
        poison = poison_row(job.desc.out_fmt, result.table.dim)
        for bag in sorted(rows):
            if len(rows[bag]) != size:
                problems.append(f"bag {bag}: {len(rows[bag])} of {size} row bytes written")
            data = self.env.mem.read(base + bag * stride, size)
            observed.append((bag, data == poison, data, None))
        return observed

    def _check_update(self, job):
        """An UPDATE against each of its acceptable results in turn; the first that fits is the match."""
        attempts = []
        for result in job.results:
            problems = self._check_update_result(job, result)
            if not problems:
                job.matched = result
                return []
            attempts.append(problems)
        return attempts[0]

    def _check_update_result(self, job, result):
        """An UPDATE's record, and its row writes byte for byte: exactly the D + 1 words of each row it
        writes, once each, in entry order, all answered before the record."""
        record = job.record
        early = job.early
        if early and (record.status, record.reason) == (early.status, early.reason):
            return self._check_update_early(job, result, record)
        problems = [f"record {d}" for d in result.completion.diff(record)]
        if result.writes or job.writes:
            start, end = result.region()
            size = end - start
            want = np.zeros(size, dtype=np.uint8)
            mask = np.zeros(size, dtype=np.uint8)
            for address, data in result.writes:
                want[address - start:address - start + len(data)] = np.frombuffer(data, dtype=np.uint8)
                mask[address - start:address - start + len(data)] = 1
            seen = np.zeros(size, dtype=np.uint8)
            count = np.zeros(size, dtype=np.uint16)
            previous = start
            for _, address, data in job.writes:
                if not (start <= address and address + len(data) <= end):
                    problems.append(f"row write of {len(data)} bytes at {address:#x} outside the trained rows")
                    continue
                if address < previous:
                    problems.append(f"row write at {address:#x} after one at {previous:#x}, not in entry order")
                previous = address
                seen[address - start:address - start + len(data)] = np.frombuffer(data, dtype=np.uint8)
                count[address - start:address - start + len(data)] += 1
            stray = np.nonzero((count > 0) & (mask == 0))[0]
            if len(stray):
                problems.append(f"{len(stray)} bytes written outside the rows' D + 1 words, first at "
                                f"{start + int(stray[0]):#x}")
            missing = np.nonzero((count == 0) & (mask == 1))[0]
            if len(missing):
                problems.append(f"{len(missing)} row bytes not written, first at {start + int(missing[0]):#x}")
            twice = np.nonzero(count > 1)[0]
            if len(twice):
                problems.append(f"{len(twice)} bytes written more than once, first at {start + int(twice[0]):#x}")
            differ = np.nonzero((mask == 1) & (count > 0) & (seen != want))[0]
            if len(differ):
                first = int(differ[0])
                row, offset = divmod(first, result.table.stride)
                problems.append(f"{len(differ)} row bytes differ from the model, first row {row} byte {offset}: "
                                f"seen {bytes(seen[first:first + 8]).hex()}, expected "
                                f"{bytes(want[first:first + 8]).hex()}")
        times = [t for t, _, _ in job.writes] + job.bresp_times
        if times and job.record_time < max(times):
            problems.append("completion record written before the last row write or its response")
        return problems

    def _check_update_early(self, job, result, record):
        """An UPDATE ended early: entries 0 to j-1 as in the full run and j to k-1 writing no row, with
        0 <= j <= k <= U, k - j <= 9 and, for an abort, j < U."""
        problems = []
        job.ended_early = True
        early = job.early
        entries = result.desc.entries
        expected = result.completion
        for name in ("opcode", "queue", "tag"):
            if getattr(record, name) != getattr(expected, name):
                problems.append(f"record {name} {getattr(record, name):#x}, expected {getattr(expected, name):#x}")
        if record.index or record.bag or record.row_bag:
            problems.append(f"record INDEX {record.index:#x}, BAG {record.bag}, ROW_BAG {record.row_bag} after an "
                            f"early end")

        # Which full-run rows were written, whole and as the model has them
        written = set()
        rows = {address: (u, data) for u, (address, data) in
                zip([e.entry for e in result.entries if e.written], result.writes)}
        seen = {}
        for _, address, data in job.writes:
            for k, value in enumerate(data):
                count, _ = seen.get(address + k, (0, 0))
                seen[address + k] = (count + 1, value)
        for address, (u, data) in rows.items():
            bytes_seen = [seen.pop(address + k, (0, 0)) for k in range(len(data))]
            if not any(count for count, _ in bytes_seen):
                continue
            if [count for count, _ in bytes_seen] != [1] * len(data):
                problems.append(f"entry {u}: its row was written in part or more than once")
            elif bytes(value for _, value in bytes_seen) != data:
                problems.append(f"entry {u}: its row differs from the model")
            written.add(u)
        if seen:
            problems.append(f"{len(seen)} bytes written outside the rows of the full run, first at {min(seen):#x}")

        # j lies between the entry after the last row written and the next entry that would have written one
        low = max(written) + 1 if written else 0
        full = [entry.written for entry in result.entries]
        missing = [u for u in range(low) if full[u] and u not in written]
        if missing:
            problems.append(f"entry {missing[0]} wrote no row, but entry {low - 1} after it did")
        high = next((u for u in range(low, entries) if full[u]), entries)
        if early.cause == "abort":
            high = min(high, entries - 1)
        count = record.bags_out
        least = max(low, count - 9)
        if not (least <= min(high, count) and count <= entries):
            problems.append(f"ENTRIES_OUT {count} fits no first open entry j from {low} to {high} (k - j <= 9)")
        if record.bags_poisoned != count - len(written):
            problems.append(f"ROWS_NOT_WRITTEN {record.bags_poisoned}, but {count} entries output and "
                            f"{len(written)} rows written")
        fewest = sum(entry.skipped for entry in result.entries[:least])
        most = sum(entry.skipped for entry in result.entries[:count])
        if not fewest <= record.skipped <= most:
            problems.append(f"SKIPPED {record.skipped}, expected {fewest} to {most}")
        times = [t for t, _, _ in job.writes] + job.bresp_times
        if times and job.record_time < max(times):
            problems.append("completion record written before the last row write or its response")
        job.first_open = least
        return problems

    def _compare(self, job, result, record, observed):
        problems = []
        expected = result.completion
        early = job.early
        if early and (record.status, record.reason) == (early.status, early.reason):
            job.ended_early = True
            bags = [(bag, poisoned, data) for bag, poisoned, data, _ in observed]
            found, job.first_open = check_early_end(result, bags, record, early)
            problems += found
            for name in ("opcode", "queue", "tag"):
                if getattr(record, name) != getattr(expected, name):
                    problems.append(f"record {name} {getattr(record, name):#x}, expected "
                                    f"{getattr(expected, name):#x}")
            return problems

        problems += [f"record {d}" for d in expected.diff(record)]
        if len(observed) != len(result.bags):
            problems.append(f"{len(observed)} bags output, expected {len(result.bags)}")
        for position, (bag, poisoned, data, packet) in enumerate(observed[:len(result.bags)]):
            want = result.bags[position]
            if job.any_bag_result:
                want = next((other.bags[position] for other in job.results
                             if position < len(other.bags) and other.bags[position].data == data), want)
            if bag != want.bag:
                problems.append(f"output {position} is bag {bag}, expected bag {want.bag}")
            if packet is not None and poisoned != want.poisoned:
                problems.append(f"bag {want.bag} poison {poisoned}, expected {want.poisoned}")
            if data != want.data:
                first = next(k for k in range(min(len(data), len(want.data)) + 1)
                             if k == len(data) or k == len(want.data) or data[k] != want.data[k])
                problems.append(f"bag {want.bag} differs from byte {first}: "
                                f"seen {data[first:first + 8].hex()}, expected {want.data[first:first + 8].hex()}")
            if packet is not None:
                expected_packet = result.stream_packets([want])[0]
                if packet.tuser != expected_packet.tuser:
                    problems.append(f"bag {want.bag} TUSER {packet.tuser:#x}, expected {expected_packet.tuser:#x}")
                keeps = [keep for _, keep, _ in expected_packet.beats]
                if packet.keeps != keeps:
                    problems.append(f"bag {want.bag} TKEEP {[hex(k) for k in packet.keeps]}, "
                                    f"expected {[hex(k) for k in keeps]}")
        return problems
