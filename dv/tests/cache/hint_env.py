"""Model and monitor of hint lookups in nh_cache with nh_mshr, from the rules of Prefetch hints."""

from collections import Counter, deque
from dataclasses import dataclass

from cache_env import (DECERR, ERR_ROW_DECERR, ERR_ROW_SLVERR, ERR_ROW_TIMEOUT, SETS, SLVERR, WAYS,
                       in_inv_range)

NUM_MSHRS = 256
PF_RESERVE = 64
PF_HINT_ENDS = 3
MSHR_MASK = NUM_MSHRS - 1
SECTOR_BITS = 42

# An allocation reaches the port to nh_mshr a few cycles after its decision,
# and a fill or error fill ends a line's filling state a few cycles after it
# is seen, so states this far past a hint's outcome may still be the ones it
# was decided on
LAG = 8
OUTCOME_LIMIT = 16
END_LAG = 12
TIMEOUT_MARGIN = 8
FREE_LAG = 8


@dataclass
class Hint:
    number: int
    bank: int
    sector: int
    queue: int
    ways: int
    taken: int
    outcome: str = None
    decided: int = None
    alloc: tuple = None


@dataclass
class HintRead:
    sector: int
    mshr: int
    accepted: int
    reasons: frozenset
    required: bool
    matched: bool = False


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


class HintMonitor:
    """Follows the lines of every set from the traffic between nh_cache and nh_mshr,
    and checks each hint outcome, hint allocation, end notice and hint record.

    A set is kept as a list of snapshots, one per allocation, fill or error
    fill seen. A hint is judged on the snapshots that its decision may have
    seen: for a fetched hint those between the set's last change before its
    own allocation and that allocation (a bank allocates in decision order),
    for the others those from its acceptance to a few cycles past its
    outcome. The free MSHR count is read every cycle from the bench's busy
    count.
    """

    def __init__(self, bench, queue=3, tag=0x5A17, table=9):
        self.bench = bench
        self.dut = bench.dut
        self.queue = queue
        self.tag = tag
        self.table = table
        self.dut.pf_queue.value = queue
        self.dut.pf_tag.value = tag
        self.dut.pf_table.value = table

        empty = tuple((None, False) for _ in range(WAYS))
        self.snapshots = {}
        self.empty = empty
        self.invalidates = []
        self.allocated = {}
        self.maybe_cleared = set()
        self.pending = [deque(), deque()]
        self.waiting_alloc = [deque(), deque()]
        self.spare_allocs = [deque(), deque()]
        self.judge_queue = deque()
        self.hints = []
        self.free = {}
        self.free_low = {}
        self.alloc_times = []
        self.hint_mshrs = {}
        self.line_of_mshr = {}
        self.reads = []
        self.ar_seen = 0
        self.ends_expected = []
        self.ends_seen = 0
        self.held = 0
        self.held_at = {}
        self.hint_allocs = 0
        self.reserve_checks = deque()
        self.free_count_seen = None
        self.stats = Counter()
        self.log_seen = 0
        self.records_seen = 0
        bench.watchers.append(self.sample)

    def fail(self, message):
        self.bench.fail(message)

    # ------------------------------------------------------------------
    # Set shadow

    def _state(self, index, cycle):
        state = self.empty
        for when, ways in self.snapshots.get(index, []):
            if when > cycle:
                break
            state = ways
        return state

    def _states(self, index, first, last):
        """Every state of the set from the one in force at cycle first to cycle last."""
        states = [self._state(index, first)]
        for when, ways in self.snapshots.get(index, []):
            if first < when <= last:
                states.append(ways)
        return states

    def _change(self, index, way, sector=..., filling=None):
        self.maybe_cleared = {entry for entry in self.maybe_cleared if entry[:2] != (index, way)}
        history = self.snapshots.setdefault(index, [])
        ways = list(history[-1][1] if history else self.empty)
        old_sector, old_filling = ways[way]
        ways[way] = (old_sector if sector is ... else sector, old_filling if filling is None else filling)
        history.append((self.bench.cycle, tuple(ways)))

    def _clear_sector(self, sector):
        index = sector % SETS
        for way, (held, _) in enumerate(self._state(index, self.bench.cycle)):
            if held == sector:
                self._change(index, way, sector=None)

    def note_invalidate(self, everything, start, limit, first_cycle):
        """An invalidate that ran from first_cycle to now. Lines allocated before it began
        are cleared. A line allocated while it ran may have been allocated after the walk
        passed its set, so it may stay or not."""
        for index, history in self.snapshots.items():
            for way, (held, _) in enumerate(history[-1][1]):
                if held is None or not in_inv_range(held, everything, start, limit):
                    continue
                if self.allocated.get((index, way), 0) < first_cycle:
                    self._change(index, way, sector=None)
                else:
                    self.maybe_cleared.add((index, way, held))

    async def invalidate(self, start=0, limit=0, everything=False):
        entry = [self.bench.cycle, None, everything, start, limit]
        self.invalidates.append(entry)
        await self.bench.invalidate(start, limit, everything)
        entry[1] = self.bench.cycle
        self.note_invalidate(everything, start, limit, entry[0])

    def forget_set(self, index):
        """The set changed in a way the shadow does not follow (an ECC recovery): judge no
        hint on it from here on until the test lets it be seen again."""
        self.snapshots[index] = [(self.bench.cycle, self.empty)]
        self.stats["sets_forgotten"] += 1

    # ------------------------------------------------------------------
    # Each cycle, in the read-only phase

    def sample(self, taken):
        bench = self.bench
        dut = self.dut
        cycle = bench.cycle
        self.free[cycle] = NUM_MSHRS - int(dut.mshr_busy.value)
        self.free_low[cycle] = self.free[cycle] - int(dut.mshr_reserved.value)

        # Hints taken this cycle
        while self.log_seen < len(bench.hint_log):
            when, bank, sector, queue, ways = bench.hint_log[self.log_seen]
            self.log_seen += 1
            hint = Hint(len(self.hints), bank, sector, queue, ways, when)
            self.hints.append(hint)
            self.pending[bank].append(hint)

        # Reads accepted on AR for hint MSHRs
        while self.ar_seen < len(bench.ar_log):
            read = bench.ar_log[self.ar_seen]
            self.ar_seen += 1
            mshr = read.rid & MSHR_MASK
            owner = self.hint_mshrs.get(mshr)
            if owner is not None and owner[1] == read.sector:
                self._hint_read(read, mshr)

        self._outcomes(cycle)
        self._allocations(cycle)
        self._fills_and_updates(cycle)
        self._records()
        self._ends(cycle)
        self._free_count(cycle)

        while self.judge_queue and self.judge_queue[0][0] <= cycle:
            _, hint = self.judge_queue.popleft()
            self._judge(hint)
        while self.reserve_checks and self.reserve_checks[0][0] <= cycle:
            _, when, slack, hint = self.reserve_checks.popleft()
            free = self.free[cycle]
            if free + slack < PF_RESERVE:
                self.fail(f"hint {hint.number} (sector {hint.sector:#x}) allocated at cycle {when} and left "
                          f"{free} MSHRs free, with {slack} other allocations near it")

        for bank in range(2):
            if self.pending[bank] and cycle - self.pending[bank][0].taken > OUTCOME_LIMIT:
                hint = self.pending[bank][0]
                self.fail(f"bank {bank}: no outcome for hint {hint.number} (sector {hint.sector:#x}) "
                          f"taken at cycle {hint.taken}")

    def _outcomes(self, cycle):
        dut = self.dut
        valid = int(dut.hint_outcome_valid.value)
        kinds = {"present": int(dut.hint_present.value), "fetched": int(dut.hint_fetched.value),
                 "dropped": int(dut.hint_dropped.value)}
        for bank in range(2):
            if not (valid >> bank) & 1:
                continue
            names = [name for name, bits in kinds.items() if (bits >> bank) & 1]
            if len(names) != 1:
                self.fail(f"bank {bank}: hint outcome {names} at cycle {cycle} is not one-hot")
            if not self.pending[bank]:
                self.fail(f"bank {bank}: hint outcome {names[0]} at cycle {cycle} with no hint taken")
            hint = self.pending[bank].popleft()
            hint.outcome = names[0]
            hint.decided = cycle
            self.stats[names[0]] += 1
            if hint.outcome == "fetched":
                if self.spare_allocs[bank]:
                    hint.alloc = self.spare_allocs[bank].popleft()
                    self._check_alloc(hint)
                else:
                    self.waiting_alloc[bank].append(hint)
            else:
                self.judge_queue.append((cycle + LAG, hint))

    def _allocations(self, cycle):
        dut = self.dut
        valid = int(dut.mshr_alloc.value)
        hint_bits = int(dut.alloc_hint.value)
        ways = int(dut.alloc_way.value)
        bypass = int(dut.alloc_bypass.value)
        refetch = int(dut.alloc_refetch.value)
        mshrs = int(dut.alloc_mshr.value)
        sectors = int(dut.alloc_sector.value)
        for bank in range(2):
            if not (valid >> bank) & 1:
                continue
            way = field(ways, bank, 3)
            mshr = field(mshrs, bank, 8)
            sector = field(sectors, bank, SECTOR_BITS)
            is_hint = (hint_bits >> bank) & 1
            self.alloc_times.append((cycle, bank, bool(is_hint)))
            self.hint_mshrs.pop(mshr, None)
            self.line_of_mshr.pop(mshr, None)
            if (bypass >> bank) & 1 or (refetch >> bank) & 1:
                if is_hint:
                    self.fail(f"bank {bank}: hint allocation of sector {sector:#x} at cycle {cycle} is a bypass "
                              "or a refetch")
                if (refetch >> bank) & 1:
                    self._clear_sector(sector)
                continue
            index = sector % SETS
            self._change(index, way, sector=sector, filling=True)
            self.allocated[(index, way)] = cycle
            self.line_of_mshr[mshr] = sector
            if not is_hint:
                continue
            self.hint_allocs += 1
            self.hint_mshrs[mshr] = (cycle, sector)
            record = (cycle, mshr, way, sector)
            if self.waiting_alloc[bank]:
                hint = self.waiting_alloc[bank].popleft()
                hint.alloc = record
                self._check_alloc(hint)
            else:
                self.spare_allocs[bank].append(record)

    def _fills_and_updates(self, cycle):
        dut = self.dut
        fill_write = int(dut.fill_write.value)
        fill_set = int(dut.fill_set.value)
        fill_way = int(dut.fill_way.value)
        fill_mshr = int(dut.fill_mshr.value)
        tag_update = int(dut.tag_update.value)
        update_mshr = int(dut.tag_update_mshr.value)
        for port in range(2):
            if (fill_write >> port) & 1:
                self._change(field(fill_set, port, 9), field(fill_way, port, 3), filling=False)
                self._hint_done(field(fill_mshr, port, 8), cycle)
        for bank in range(2):
            if (tag_update >> bank) & 1:
                # The error fill clears the line that the MSHR's own allocation made
                mshr = field(update_mshr, bank, 8)
                sector = self.line_of_mshr.get(mshr)
                if sector is not None:
                    index = sector % SETS
                    for way, (held, _) in enumerate(self._state(index, cycle)):
                        if held == sector:
                            self._change(index, way, sector=None, filling=False)
                self._hint_done(mshr, cycle)

    def _hint_done(self, mshr, cycle):
        if mshr in self.hint_mshrs:
            del self.hint_mshrs[mshr]
            self.ends_expected.append(cycle)

    # ------------------------------------------------------------------
    # Judging one hint

    def _window(self, hint):
        index = hint.sector % SETS
        first = hint.taken - 1
        if hint.outcome == "fetched":
            own = hint.alloc[0]
            last_change = max([when for when, _ in self.snapshots.get(index, []) if when < own] + [first])
            return index, last_change, own - 1
        return index, first, hint.decided + LAG

    def _judge(self, hint):
        index, first, last = self._window(hint)
        states = self._states(index, first, last)
        valid = [any(held == hint.sector for held, _ in state) for state in states]
        if any(entry[0] == index and entry[2] == hint.sector for entry in self.maybe_cleared):
            valid += [True, False]
        for begin, end, everything, start, limit in self.invalidates:
            running = end is None or end >= first - LAG
            if begin <= last + LAG and running and in_inv_range(hint.sector, everything, start, limit):
                valid += [True, False]
        may_be_valid = any(valid)
        may_be_absent = not all(valid)
        qualifies = [any((hint.ways >> way) & 1 and not filling for way, (_, filling) in enumerate(state))
                     for state in states]
        cycles = [c for c in range(first - FREE_LAG, last + 1) if c in self.free]
        frees = [self.free[c] for c in cycles] + [self.free_low[c] for c in cycles]
        others = sum(1 for when, _, _ in self.alloc_times
                     if first <= when <= last + LAG and not (hint.alloc and when == hint.alloc[0]))
        reserve_may_pass = max(frees) >= PF_RESERVE + 1
        reserve_may_fail = min(frees) - others < PF_RESERVE + 1

        allowed = set()
        if may_be_valid:
            allowed.add("present")
        if may_be_absent:
            if any(qualifies) and reserve_may_pass:
                allowed.add("fetched")
            if not all(qualifies) or reserve_may_fail:
                allowed.add("dropped")
        if hint.outcome not in allowed:
            self._explain(hint, index)
            self.fail(f"hint {hint.number} of sector {hint.sector:#x} (bank {hint.bank}, ways {hint.ways:#04x}, "
                      f"taken at cycle {hint.taken}) was {hint.outcome} at cycle {hint.decided}; the model allows "
                      f"{sorted(allowed)} (valid {valid}, a way qualifies {qualifies}, free {min(frees)} to "
                      f"{max(frees)} with {others} allocations near it)")
        self.stats["judged"] += 1

    def _explain(self, hint, index):
        """Log the set's recent history and the sector's reads before a failure."""
        log = self.dut._log
        for when, ways in self.snapshots.get(index, [])[-8:]:
            log.error(f"set {index} at cycle {when}: " + ", ".join(
                f"{way}:{'-' if held is None else hex(held)}{'*' if filling else ''}"
                for way, (held, filling) in enumerate(ways)))
        lookups = [(when, "hint", sector, ways) for when, _, sector, _, ways in self.bench.hint_log
                   if sector % SETS == index and hint.taken - 40 <= when <= hint.decided]
        lookups += [(when, "demand", sector, None) for sector, whens in self.bench.issue_log.items()
                    for when in whens if sector % SETS == index and hint.taken - 40 <= when <= hint.decided]
        for when, kind, sector, ways in sorted(lookups):
            log.error(f"{kind} lookup of {sector:#x} taken at cycle {when}" + ("" if ways is None else f", ways {ways:#04x}"))
        for read in self.bench.reads_of(hint.sector):
            log.error(f"read of {hint.sector:#x}: id {read.rid:#x} accepted {read.accepted} due {read.due} "
                      f"resp {read.resp} dropped {read.dropped}")

    def _check_alloc(self, hint):
        when, mshr, way, sector = hint.alloc
        if sector != hint.sector:
            self.fail(f"hint {hint.number} of sector {hint.sector:#x} was fetched, but the hint allocation at "
                      f"cycle {when} is of sector {sector:#x}")
        if not (hint.ways >> way) & 1:
            self.fail(f"hint {hint.number} of sector {hint.sector:#x} allocated way {way} outside its ways "
                      f"{hint.ways:#04x}")
        if when < hint.taken:
            self.fail(f"hint {hint.number} allocated at cycle {when}, before it was taken at {hint.taken}")
        index = sector % SETS
        if self._state(index, when - 1)[way][1]:
            self.fail(f"hint {hint.number} of sector {sector:#x} allocated way {way} of set {index}, which was "
                      "filling")
        slack = sum(1 for cycle, _, is_hint in self.alloc_times if when - 4 <= cycle <= when and not is_hint)
        self.reserve_checks.append((self.bench.cycle + 1, when, slack, hint))
        self.judge_queue.append((self.bench.cycle, hint))

    # ------------------------------------------------------------------
    # Reads, records, end notices and the free count

    def _hint_read(self, read, mshr):
        limit = self.bench.limit
        wait = read.due - read.accepted
        reasons = set()
        required = True
        if read.dropped or wait > limit + TIMEOUT_MARGIN:
            reasons.add(ERR_ROW_TIMEOUT)
        elif wait >= limit - TIMEOUT_MARGIN:
            reasons.add(ERR_ROW_TIMEOUT)
            required = False
        if not read.dropped and read.resp == SLVERR:
            reasons.add(ERR_ROW_SLVERR)
        if not read.dropped and read.resp == DECERR:
            reasons.add(ERR_ROW_DECERR)
        if len(reasons) > 1:
            required = False
        self.reads.append(HintRead(read.sector, mshr, read.accepted, frozenset(reasons), required and bool(reasons)))

    def _records(self):
        records = self.bench.mshr_records
        while self.records_seen < len(records):
            cycle, reason, queue, tag, table, bag, index = records[self.records_seen]
            self.records_seen += 1
            if (queue, tag, table, bag) != (self.queue, self.tag, self.table, 0):
                self.fail(f"hint record at cycle {cycle} names queue {queue}, tag {tag:#x}, table {table}, bag "
                          f"{bag}; the running command is queue {self.queue}, tag {self.tag:#x}, table "
                          f"{self.table}, bag 0")
            if index & 63:
                self.fail(f"hint record at cycle {cycle} has INDEX {index:#x}, not a sector's byte address")
            match = next((read for read in self.reads
                          if not read.matched and read.sector == index >> 6 and reason in read.reasons), None)
            if match is None:
                self.fail(f"hint record {reason} at cycle {cycle} for INDEX {index:#x} matches no failed hint read")
            match.matched = True
            self.stats[f"record_{reason}"] += 1

    def _ends(self, cycle):
        # A hint MSHR whose record waits at a held error port ends late, so every cycle in
        # which nh_mshr offers a record that is not taken moves its notice on by one
        if (int(self.dut.err_valid.value) >> 1) & 1 and not (int(self.dut.err_ready.value) >> 1) & 1:
            self.held += 1
        self.held_at[cycle] = self.held
        ends = int(self.dut.hint_end.value)
        if ends > PF_HINT_ENDS:
            self.fail(f"{ends} hint end notices in cycle {cycle}")
        self.ends_seen += ends
        if self.ends_seen > self.hint_allocs:
            self.fail(f"cycle {cycle}: {self.ends_seen} hint end notices for {self.hint_allocs} hint allocations")
        due = sum(1 for when in self.ends_expected
                  if when <= cycle - END_LAG - (self.held - self.held_at.get(when, self.held)))
        if self.ends_seen < due:
            self.fail(f"cycle {cycle}: {self.ends_seen} hint end notices, but {due} hint MSHRs ended "
                      f"{END_LAG} or more cycles ago")

    def _free_count(self, cycle):
        """The registered count may leave out the candidates that nh_mshr holds for the
        banks, may take an allocation a cycle before the busy count shows it and a freed
        MSHR some cycles after, so it is checked a cycle late against the cycles around it."""
        if self.free_count_seen is not None:
            when, count = self.free_count_seen
            cycles = [c for c in range(when - FREE_LAG, cycle + 1) if c in self.free]
            low = min(self.free_low[c] for c in cycles)
            high = max(self.free[c] for c in cycles)
            if not low <= count <= high:
                self.fail(f"cycle {when}: free count {count}, while {low} to {high} MSHRs were free, less "
                          f"candidates, from cycle {when - FREE_LAG} to {cycle}")
        self.free_count_seen = (cycle, int(self.dut.free_count.value))

    # ------------------------------------------------------------------
    # End of a test

    def check_done(self):
        """Call after the bench has drained: every hint decided and judged, every hint MSHR
        ended with one notice, and every failed hint read recorded once."""
        for bank in range(2):
            if self.pending[bank] or self.waiting_alloc[bank] or self.spare_allocs[bank]:
                self.fail(f"bank {bank}: {len(self.pending[bank])} hints without an outcome, "
                          f"{len(self.waiting_alloc[bank])} fetched hints without an allocation and "
                          f"{len(self.spare_allocs[bank])} hint allocations without a fetched hint")
        while self.judge_queue:
            self._judge(self.judge_queue.popleft()[1])
        if self.ends_seen != self.hint_allocs:
            self.fail(f"{self.ends_seen} hint end notices for {self.hint_allocs} hint allocations")
        count = int(self.dut.free_count.value)
        if count != NUM_MSHRS:
            self.fail(f"free count {count} with every MSHR free")
        missing = [read for read in self.reads if read.required and not read.matched]
        if missing:
            read = missing[0]
            self.fail(f"{len(missing)} failed hint reads without a record, the first of sector {read.sector:#x} "
                      f"accepted at cycle {read.accepted} ({sorted(read.reasons)})")

    def outcome_of(self, number):
        return self.hints[number].outcome

    def outcomes(self):
        return [hint.outcome for hint in self.hints]
