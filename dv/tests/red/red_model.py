"""Token streams for the reducer under the window rules, and the pooled result for each bag."""

import math
import sys
from dataclasses import dataclass, field
from itertools import zip_longest
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "fp"))

import fp_model  # noqa: E402
from nh_structs import (  # noqa: E402
    ERR_ACC_ECC, ERR_INDEX_OOR, ERR_NONE, ERR_ROB_ECC, LANES, POOL_MAX, POOL_MEAN, POOL_SUM, POOL_WSUM, WINDOW_SLOTS,
)

ONE = 0x3F800000


@dataclass
class Token:
    kind: str  # "row", "skip", "oor" or "empty"
    index: int = 0
    data: list = field(default_factory=list)
    weight: int = ONE
    poison_chunk: int = -1  # chunk whose beat carries a row error, -1 for none
    row_bag: bool = False  # the one token of an UPDATE's row bag W(u)
    momentum: int = 0  # a row bag's momentum word, on the row's last beat
    reason: int = ERR_INDEX_OOR  # cause of an "oor" marker


@dataclass
class Job:
    job_slot: int
    pool: int
    dim: int
    queue: int = 0
    tag: int = 0
    table_id: int = 0
    bags: list = field(default_factory=list)  # lists of tokens
    update: bool = False  # bags are G(0), W(0), G(1), W(1) and so on, numbered by entry


@dataclass
class Bag:
    job: Job
    number: int
    tokens: list
    seq: int = 0
    next_token: int = 0
    ecc_poison: bool = False

    @property
    def slot(self):
        return self.seq % WINDOW_SLOTS

    @property
    def row_bag(self):
        return bool(self.tokens) and self.tokens[0].row_bag


def chunks(dim):
    return (dim + LANES - 1) // LANES


def random_value(rng, special_rate=0.02):
    pick = rng.random()
    if pick < special_rate:
        return rng.choice([0x7F800000, 0xFF800000, 0x7FC00000, 0x7F800001, 0x80000000, 0x00000000, 0x00000003])
    if pick < 0.1:
        return rng.getrandbits(32) & 0x807FFFFF | (rng.randint(0, 4) << 23)
    return rng.getrandbits(32) & 0x807FFFFF | (rng.randint(118, 136) << 23)


def random_bag(rng, dim, rows, skip_rate=0.0, oor_rate=0.0, error_rate=0.0, special_rate=0.02):
    tokens = []
    for _ in range(rows):
        index = rng.getrandbits(32)
        pick = rng.random()
        if pick < skip_rate:
            tokens.append(Token("skip", index))
        elif pick < skip_rate + oor_rate:
            tokens.append(Token("oor", index))
        else:
            poison_chunk = rng.randrange(chunks(dim)) if rng.random() < error_rate else -1
            data = [random_value(rng, special_rate) for _ in range(dim)]
            weight = random_value(rng, special_rate)
            tokens.append(Token("row", index, data, weight, poison_chunk))
    if not tokens:
        tokens.append(Token("empty"))
    return tokens


def update_entry(rng, dim, rows, row, **bag_args):
    """The bags G(u) and W(u) of one UPDATE entry: contributions, then the trained row."""
    gradient = random_bag(rng, dim, rows, **bag_args)
    data = [random_value(rng, bag_args.get("special_rate", 0.02)) for _ in range(dim)]
    return [gradient, [Token("row", row, data, weight=rng.getrandbits(32), row_bag=True,
                             momentum=random_value(rng))]]


def window_order(jobs, rng, open_bags=WINDOW_SLOTS, first_seq=0, interleave=False):
    """Issue order of (bag, token, first, last) and ("eoj", job) entries.

    Up to open_bags bags are open and issue round-robin, a bag's last token
    follows the previous bag's, and window slot = bag sequence number mod 8
    across jobs, as the architecture lays down. With interleave the jobs' bags
    take turns in the sequence, so a job's bags sit between another's.
    """
    per_job = [[(job, number // 2 if job.update else number, tokens) for number, tokens in enumerate(job.bags)]
               for job in jobs]
    if interleave:
        sequence = [item for group in zip_longest(*per_job) for item in group if item is not None]
    else:
        sequence = [item for group in per_job for item in group]
    bags = []
    for job, number, tokens in sequence:
        bags.append(Bag(job, number, tokens, seq=first_seq + len(bags)))
    job_last = {id(job): max((b.seq for b in bags if b.job is job), default=None) for job in jobs}
    order = []
    waiting = list(bags)
    open_list = []
    pointer = 0
    # Jobs without bags still end in order
    pending_empty_jobs = [job for job in jobs if not job.bags]
    while waiting or open_list:
        while waiting and len(open_list) < open_bags:
            open_list.append(waiting.pop(0))
        issued = False
        for step in range(len(open_list)):
            position = (pointer + step) % len(open_list)
            bag = open_list[position]
            is_last = bag.next_token == len(bag.tokens) - 1
            if is_last and position != 0:
                continue
            order.append((bag, bag.tokens[bag.next_token], bag.next_token == 0, is_last))
            bag.next_token += 1
            if is_last:
                open_list.pop(0)
                pointer = position % max(len(open_list), 1)
                if job_last[id(bag.job)] == bag.seq:
                    order.append(("eoj", bag.job))
            else:
                pointer = (position + 1) % len(open_list)
            issued = True
            break
        assert issued, "window stalled"
    for job in pending_empty_jobs:
        order.append(("eoj", job))
    return order, bags


def beats_of(entry):
    """Lane beats of one issued entry, as field dictionaries."""
    if entry[0] == "eoj":
        return [dict(eoj=1, job_slot=entry[1].job_slot)]
    bag, token, first, last = entry
    job = bag.job
    common = dict(job_slot=job.job_slot, win_slot=bag.slot, bag=bag.number, index=token.index,
                  first_row=int(first), last_row=int(last), row_bag=int(token.row_bag))
    if token.kind == "skip":
        return [dict(common, no_row=1, last_chunk=1)] if last else []
    if token.kind in ("oor", "empty"):
        poison = token.kind == "oor"
        return [dict(common, no_row=1, last_chunk=1, poison=int(poison), reason=token.reason if poison else 0)]
    beats = []
    count = chunks(job.dim)
    for chunk in range(count):
        lanes = token.data[chunk * LANES:(chunk + 1) * LANES]
        valid = len(lanes)
        poison = chunk == token.poison_chunk
        last_chunk = chunk == count - 1
        weight = token.momentum if token.row_bag and last_chunk else token.weight
        beats.append(dict(
            common, data=lanes + [0] * (LANES - valid), lane_valid=(1 << valid) - 1, chunk=chunk,
            last_chunk=int(last_chunk), weight=weight, poison=int(poison),
            reason=ERR_ROB_ECC if poison else 0,
        ))
    return beats


def pool_bag(bag):
    """Expected final beats of one bag: pooled lanes, count, poison and first cause.

    A row bag keeps its row as the first row of a max bag is kept, which is
    every bit of it except that a NaN becomes the canonical one (nh_deq has
    already made every FP32 NaN canonical). It also leaves with its momentum
    and, unless poisoned, its row number in index.
    """
    job = bag.job
    acc = [0] * job.dim
    count = 0
    poison, reason, index = False, ERR_NONE, 0
    momentum = 0
    for token in bag.tokens:
        if token.kind == "oor" and not poison:
            poison, reason, index = True, token.reason, token.index
        if token.kind != "row":
            continue
        if token.poison_chunk >= 0 and not poison:
            poison, reason, index = True, ERR_ROB_ECC, token.index
        if bag.row_bag:
            momentum = token.momentum
            if not poison:
                index = token.index
        for lane, x in enumerate(token.data):
            if job.pool == POOL_MAX or bag.row_bag:
                acc[lane] = fp_model.maximum_number(x, x) if count == 0 else fp_model.maximum_number(acc[lane], x)
            elif job.pool == POOL_WSUM:
                acc[lane] = fp_model.fma(token.weight, x, acc[lane])
            else:
                acc[lane] = fp_model.add(acc[lane], x)
        count += 1
    if bag.ecc_poison and not poison:
        poison, reason, index = True, ERR_ACC_ECC, 0
    if count == 0:
        acc = [0] * job.dim
    finals = []
    for chunk in range(chunks(job.dim)):
        lanes = acc[chunk * LANES:(chunk + 1) * LANES]
        finals.append(dict(
            data=lanes, lane_valid=(1 << len(lanes)) - 1, chunk=chunk, last_chunk=int(chunk == chunks(job.dim) - 1),
            job_slot=job.job_slot, bag=bag.number, count=count, has_data=int(count > 0), poison=int(poison),
            reason=reason, index=index, eoj=0, row_bag=int(bag.row_bag), momentum=momentum,
        ))
    return finals


def expected_finals(order):
    """Final beats in close order: each bag at its last token, each job end at its marker."""
    finals = []
    for entry in order:
        if entry[0] == "eoj":
            finals.append(dict(eoj=1, job_slot=entry[1].job_slot))
        elif entry[3]:
            finals.extend(pool_bag(entry[0]))
    return finals


def mean_of(final):
    """The finisher's mean of one pooled chunk, lane by lane."""
    return [fp_model.mean(value, final["count"]) for value in final["data"]]


__all__ = [
    "Job", "Token", "Bag", "random_bag", "update_entry", "window_order", "beats_of", "pool_bag", "expected_finals",
    "chunks", "POOL_SUM", "POOL_WSUM", "POOL_MEAN", "POOL_MAX", "math",
]
