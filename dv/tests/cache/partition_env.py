"""Checks of the cache's decide stage against the partition model, and of the lookup counts."""

from collections import Counter, deque

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from partition_model import ALL_WAYS, WAYS, AgeOrder, SetState, choose_victim

BANKS = 2
SETS = 512
SECTOR_W = 42
SLOT_W = 9
LRU_W = 28
WAY_W = 3

DEC_NONE, DEC_HIT, DEC_MERGE, DEC_ALLOC, DEC_BYPASS, DEC_REPLAY, DEC_TAG, DEC_INV = range(8)
KIND_NAMES = {DEC_HIT: "hit", DEC_MERGE: "merge", DEC_ALLOC: "alloc", DEC_BYPASS: "bypass",
              DEC_REPLAY: "replay", DEC_TAG: "tag", DEC_INV: "inv", DEC_NONE: "none"}

# A fill write and the end of its line's filling state are a few cycles apart,
# so the filling bit of a way and hit against merge are not checked that close
LANDING_WINDOW = 12


def field(value, bank, width):
    return (value >> (bank * width)) & ((1 << width) - 1)


class PartitionMonitor:
    """Follows every decision of both banks once a cycle.

    Every cycle the victim module's outputs are checked against the model's
    choice from its own inputs. Every demand lookup is checked against the
    request it came from (sector, mask), allocations against the mask, the
    filling ways and the victim, and bypasses against the rule. With
    track_sets the monitor also keeps a shadow of each set from the decisions
    it sees and the fill writes, and checks the victim's inputs and the kind of
    every decision against it. Count records of each bank are matched in order
    against the bank's decisions.
    """

    def __init__(self, bench, track_sets=False):
        self.bench = bench
        self.dut = bench.dut
        self.track_sets = track_sets
        self.sets = {}
        self.untracked = set()
        self.landing = {}
        self.expected_counts = [deque(), deque()]
        self.pending_merges = [deque(), deque()]
        self.pending_allocs = [deque(), deque()]
        self.counts = Counter()
        self.requests = Counter()
        self.stats = Counter()
        self.victim_checks = 0
        self.shadow_checks = 0
        self.skipped_cyclic = 0
        self.decisions = []
        self.running = True
        cocotb.start_soon(self._loop())

    def fail(self, message):
        self.bench.fail(message)

    def _set(self, sector):
        index = sector % SETS
        if index not in self.sets:
            self.sets[index] = None
        return index

    async def _loop(self):
        dut = self.dut
        while self.running:
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            if not int(dut.i_rst_n.value) or not int(dut.init_done.value):
                continue
            self._sample()

    def _sample(self):
        dut = self.dut
        cycle = self.bench.cycle
        fill_write = int(dut.fill_write.value)
        fill_set = int(dut.fill_set.value)
        fill_way = int(dut.fill_way.value)
        tag_update = int(dut.tag_update.value)
        alloc_valid = int(dut.mshr_alloc.value)
        alloc_way = int(dut.alloc_way.value)
        alloc_bypass = int(dut.alloc_bypass.value)
        alloc_refetch = int(dut.alloc_refetch.value)
        alloc_slot = int(dut.alloc_slot.value)
        merge_offer = int(dut.merge_offer.value)
        merge_accept = int(dut.merge_accept.value)
        count_hit = int(dut.count_hit.value)
        count_miss = int(dut.count_miss.value)
        count_queue = [int(dut.count_queue0.value), int(dut.count_queue1.value)]
        sig = {name: int(getattr(dut, name).value) for name in (
            "dec_valid", "dec_lookup", "dec_retry", "dec_kind", "dec_way", "dec_sector", "dec_slot", "dec_ways",
            "dec_tag_double", "dec_lru_double", "victim_allowed", "victim_valid", "victim_filling",
            "victim_ages", "victim_found", "victim_way", "victim_onehot")}

        for bank in range(BANKS):
            self._check_victim(bank, sig)
            if field(sig["dec_valid"], bank, 1):
                self._decision(bank, sig, cycle)

        # Fill writes end the filling state of their line
        for port in range(2):
            if (fill_write >> port) & 1:
                index = field(fill_set, port, 9)
                way = field(fill_way, port, WAY_W)
                self.landing[(index, way)] = cycle
                state = self.sets.get(index)
                if state is not None:
                    state.land(way)

        # Error-fill tag updates rewrite a set outside the decisions followed here
        for bank in range(BANKS):
            if (tag_update >> bank) & 1:
                self.stats["tag_update"] += 1

        # Allocations to nh_mshr, in decision order: the way that was decided,
        # inside the request's mask, or a bypass that was decided as one
        for bank in range(BANKS):
            if not (alloc_valid >> bank) & 1 or (alloc_refetch >> bank) & 1:
                continue
            slot = field(alloc_slot, bank, SLOT_W)
            way = field(alloc_way, bank, WAY_W)
            bypass = field(alloc_bypass, bank, 1)
            if not self.pending_allocs[bank]:
                self.fail(f"cycle {cycle}: bank {bank} allocation for slot {slot} that no decision made")
            want_slot, want_way, want_bypass, ways, was_filling = self.pending_allocs[bank].popleft()
            if (slot, bypass) != (want_slot, want_bypass) or (not bypass and way != want_way):
                self.fail(f"cycle {cycle}: bank {bank} allocation slot {slot} way {way} bypass {bypass}, decided "
                          f"slot {want_slot} way {want_way} bypass {want_bypass}")
            if not bypass and (not (ways >> way) & 1 or (was_filling >> way) & 1):
                self.fail(f"cycle {cycle}: bank {bank} allocation of way {way} for slot {slot}, mask {ways:#04x}, "
                          f"filling {was_filling:#04x}")

        # Merges accepted or refused, in decision order
        for bank in range(BANKS):
            if (merge_offer >> bank) & 1:
                if not self.pending_merges[bank]:
                    self.fail(f"cycle {cycle}: bank {bank} offered a merge that the decide stage never made")
                entry = self.pending_merges[bank].popleft()
                if (merge_accept >> bank) & 1:
                    entry[0] = "miss"
                else:
                    entry[0] = "refused"
                    self.stats["merge_refused"] += 1

        # Count records against the decisions of the bank
        for bank in range(BANKS):
            hit = (count_hit >> bank) & 1
            miss = (count_miss >> bank) & 1
            if not hit and not miss:
                continue
            if hit and miss:
                self.fail(f"cycle {cycle}: bank {bank} counted one lookup as both hit and miss")
            queue = count_queue[bank]
            expected = self.expected_counts[bank]
            while expected and expected[0][0] == "refused":
                expected.popleft()
            if not expected:
                self.fail(f"cycle {cycle}: bank {bank} counted a {'hit' if hit else 'miss'} of queue {queue} "
                          f"with no demand lookup decided and uncounted")
            kind, want_queue, slot, sector = expected.popleft()
            seen = "hit" if hit else "miss"
            if kind == "merge":
                self.fail(f"cycle {cycle}: bank {bank} counted slot {slot} before nh_mshr took or refused its merge")
            if (kind, want_queue) != (seen, queue):
                self.fail(f"cycle {cycle}: bank {bank} counted a {seen} of queue {queue} for sector {sector:#x} "
                          f"(slot {slot}), which was decided as a {kind} of queue {want_queue}")
            self.counts[(queue, seen)] += 1

    def _check_victim(self, bank, sig):
        allowed = field(sig["victim_allowed"], bank, WAYS)
        valid = field(sig["victim_valid"], bank, WAYS)
        filling = field(sig["victim_filling"], bank, WAYS)
        ages = field(sig["victim_ages"], bank, LRU_W)
        found = field(sig["victim_found"], bank, 1)
        way = field(sig["victim_way"], bank, WAY_W)
        onehot = field(sig["victim_onehot"], bank, WAYS)
        try:
            want_found, want_way = choose_victim(allowed, valid, filling, ages)
        except ValueError:
            # A matrix with a cycle orders nothing; it can only come from a RAM word never written
            self.skipped_cyclic += 1
            return
        self.victim_checks += 1
        if found != want_found or (found and (way != want_way or onehot != 1 << way)):
            self.fail(f"cycle {self.bench.cycle}: bank {bank} victim of allowed {allowed:#04x} valid {valid:#04x} "
                      f"filling {filling:#04x} ages {ages:#09x} is found={found} way={way} onehot={onehot:#04x}, "
                      f"the model gives found={int(want_found)} way={want_way}")

    def _decision(self, bank, sig, cycle):
        kind = field(sig["dec_kind"], bank, 4)
        if kind == DEC_NONE:
            return
        sector = field(sig["dec_sector"], bank, SECTOR_W)
        index = sector % SETS
        if not field(sig["dec_lookup"], bank, 1):
            # Tag updates, invalidates and scrubs rewrite the set: stop following it
            self.untracked.add(index)
            return
        retry = field(sig["dec_retry"], bank, 1)
        way = field(sig["dec_way"], bank, WAY_W)
        slot = field(sig["dec_slot"], bank, SLOT_W)
        ways = field(sig["dec_ways"], bank, WAYS)
        allowed = field(sig["victim_allowed"], bank, WAYS)
        valid = field(sig["victim_valid"], bank, WAYS)
        filling = field(sig["victim_filling"], bank, WAYS)
        ages = field(sig["victim_ages"], bank, LRU_W)
        found = field(sig["victim_found"], bank, 1)
        tag_double = field(sig["dec_tag_double"], bank, WAYS)
        lru_double = field(sig["dec_lru_double"], bank, 1)
        name = KIND_NAMES[kind]
        where = (f"cycle {cycle}: bank {bank} {name} in way {way} of sector {sector:#x} (slot {slot}, "
                 f"mask {field(sig['dec_ways'], bank, WAYS):#04x})")

        if kind in (DEC_ALLOC, DEC_BYPASS):
            self.pending_allocs[bank].append((slot, way, int(kind == DEC_BYPASS), field(sig["dec_ways"], bank, WAYS),
                                              field(sig["victim_filling"], bank, WAYS)))

        if retry:
            # The second read after a data double error: the line goes, and it is not counted
            self.untracked.add(index)
            self.stats["retry"] += 1
            return

        req = self.bench.outstanding.get(slot)
        if req is None or req.sector != sector:
            self.fail(f"{where}: no such request outstanding")
        if ways != req.ways:
            self.fail(f"{where}: the lookup carries mask {ways:#04x}, its request {req.ways:#04x}")
        if allowed != ways:
            self.fail(f"{where}: victim allowed ways {allowed:#04x}, the lookup's mask {ways:#04x}")
        self.decisions.append((cycle, bank, name, sector, way, ways, req.queue))

        if kind == DEC_ALLOC:
            if not (ways >> way) & 1:
                self.fail(f"{where}: allocated way {way} outside the mask {ways:#04x}")
            if (filling >> way) & 1:
                self.fail(f"{where}: allocated way {way}, which is filling ({filling:#04x})")
            if not found:
                self.fail(f"{where}: allocated although the victim module found no way")
            self.stats["alloc_invalid" if not (valid >> way) & 1 else
                       ("alloc_lru_masked" if ways != ALL_WAYS else "alloc_lru")] += 1
        elif kind == DEC_BYPASS:
            want_found, _ = choose_victim(ways, valid, filling, ages)
            if want_found and not tag_double:
                self.fail(f"{where}: bypassed although the mask {ways:#04x} allows a victim "
                          f"(valid {valid:#04x}, filling {filling:#04x})")
            if tag_double:
                self.stats["bypass_tag_double"] += 1
            elif ways == 0:
                self.stats["bypass_mask_zero"] += 1
            else:
                self.stats["bypass_no_allowed"] += 1
        elif kind == DEC_MERGE and not (ways >> way) & 1:
            self.stats["merge_outside_mask"] += 1
        self.stats[name] += 1

        # Expected count of this decision, matched when the bank's count record comes
        if kind == DEC_HIT:
            self.expected_counts[bank].append(["hit", req.queue, slot, sector])
        elif kind in (DEC_ALLOC, DEC_BYPASS):
            self.expected_counts[bank].append(["miss", req.queue, slot, sector])
        elif kind == DEC_MERGE:
            entry = ["merge", req.queue, slot, sector]
            self.expected_counts[bank].append(entry)
            self.pending_merges[bank].append(entry)
        elif kind != DEC_REPLAY:
            self.fail(f"{where}: a demand lookup decided as {name}")

        if self.track_sets:
            self._shadow(index, kind, way, sector, ways, valid, filling, ages, tag_double, lru_double, where, cycle)

    def _shadow(self, index, kind, way, sector, ways, valid, filling, ages, tag_double, lru_double, where, cycle):
        if index in self.untracked or tag_double:
            self.untracked.add(index)
            return
        state = self.sets.get(index)
        if state is None:
            # First lookup of the set since reset: no line yet, ages as the RAM holds them
            if valid or filling:
                self.fail(f"{where}: first lookup of the set after reset sees valid {valid:#04x} "
                          f"filling {filling:#04x}")
            state = SetState()
            order = AgeOrder.from_word(ages)
            if order is None:
                self.untracked.add(index)
                return
            state.ages = order
            self.sets[index] = state
        if lru_double:
            # An age word with a double error reads as the reset order
            state.ages.reset()
        near_landing = {w for w in range(WAYS) if cycle - self.landing.get((index, w), -LANDING_WINDOW)
                        < LANDING_WINDOW}
        settled = ~sum(1 << w for w in near_landing) & ALL_WAYS
        self.shadow_checks += 1
        if valid != state.valid:
            self.fail(f"{where}: victim sees valid {valid:#04x}, the shadow set {state.valid:#04x}")
        if (filling ^ state.filling) & settled:
            self.fail(f"{where}: victim sees filling {filling:#04x}, the shadow set {state.filling:#04x}")
        if ages != state.ages.to_word():
            self.fail(f"{where}: victim sees ages {ages:#09x} ({AgeOrder.from_word(ages)}), the shadow set "
                      f"{state.ages.to_word():#09x} ({state.ages})")
        # A way whose fill was written in the last few cycles may show either
        # filling state, so the one the victim saw is taken for it
        shadow_filling = state.filling
        state.filling = (state.filling & settled) | (filling & ~settled)
        want, want_way = state.expected_kind(sector, ways)
        state.filling = shadow_filling
        name = KIND_NAMES[kind]
        if kind != DEC_REPLAY:
            same = name == want and (want_way is None or way == want_way)
            if want in ("hit", "merge") and want_way in near_landing:
                same = name in ("hit", "merge") and way == want_way
            if not same:
                self.fail(f"{where}: the shadow set gives {want} in way {want_way} (valid {state.valid:#04x}, "
                          f"filling {state.filling:#04x}, ages {state.ages})")
        if kind == DEC_ALLOC:
            state.allocate(way, sector)
        elif kind in (DEC_HIT, DEC_MERGE):
            state.use(way)

    def note_request(self, queue):
        self.requests[queue] += 1

    def check_all_counted(self):
        """Every demand lookup decided has been counted, once, in its queue."""
        left = [[entry for entry in fifo if entry[0] != "refused"] for fifo in self.expected_counts]
        if any(left):
            self.fail(f"lookups never counted: {left[0][:4] + left[1][:4]}")
        for queue, number in self.requests.items():
            counted = self.counts[(queue, "hit")] + self.counts[(queue, "miss")]
            if counted != number:
                self.fail(f"queue {queue}: {number} requests, {counted} counted")
        extra = {queue for queue, _ in self.counts if queue not in self.requests}
        if extra:
            self.fail(f"counts for queues with no requests: {sorted(extra)}")

    def hits(self, queue):
        return self.counts[(queue, "hit")]

    def misses(self, queue):
        return self.counts[(queue, "miss")]
