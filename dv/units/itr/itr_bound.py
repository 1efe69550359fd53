#!/usr/bin/env python3
# =============================================================================
# itr_bound.py : refusal bound of the first half-iteration
# =============================================================================

import argparse
import glob
import math
import multiprocessing
import os
import time

import numpy as np

import itr_ref as ref
import itr_sizing as sizing

# =============================================================================
# Constants
# =============================================================================

CODE_LEN        = ref.CODE_LEN
SLOTS           = sizing.SLOTS
BANKS           = sizing.BANKS
QUEUES          = sizing.QUEUES
BLOCK_ROWS      = sizing.BLOCK_ROWS
TARGET          = sizing.TARGET
BERS            = "1e-3,5e-4,1e-4"
DECODED_MAX     = 8
MISCORRECT_SEED = 7
SAMPLES         = 200000
EXACT_SAMPLES   = 20000
TASK_SAMPLES    = 20000
CONFIDENCE_Z    = 3.09
TAIL_MARGIN     = 8
DRAIN_MAX       = {2: 64, 3: 64, 4: 64, 5: 64, 6: 66, 7: 78, 8: 88}
VALIDATE_BER    = 1e-3
OLD_SIZES       = {"xq": 16, "fq": 15, "drain": 64,
                   "push": {2: 6, 3: 7, 4: 7, 5: 8, 6: 8, 7: 9, 8: 9}}
SUMMARY_COUNT   = 100
CHECKS          = ("write slots", "bank FIFO room", "flip queue room")

# =============================================================================
# Geometry
# =============================================================================


def unit_maps():
    """Bank and flip queue of every array bit of the first half-iteration."""
    rows = np.arange(ref.ROWS)[:, None]
    cols = np.arange(CODE_LEN)[None, :]
    bank = ref.slope_row(rows, cols) % BANKS
    queue = np.zeros((ref.ROWS, CODE_LEN), dtype=np.int64)
    for i in range(ref.ROWS):
        for j in range(CODE_LEN):
            queue[i, j] = ref.flip_queue(ref.data_address(i, j)[0])
    return bank, queue


def column_counts(unit, units):
    return np.stack([np.count_nonzero(unit == u, axis=1) for u in range(units)], axis=1)


def step_rows(engines):
    steps = []
    for step in range(sizing.read_steps(engines)):
        first = (step % 2) * BLOCK_ROWS + (step // 2) * engines
        last = min((step % 2) * BLOCK_ROWS + BLOCK_ROWS, first + engines)
        steps.append(np.arange(first, last))
    return steps


# =============================================================================
# Corrections of a row
# =============================================================================

# Rows with up to 3 errors are corrected exactly. A row with more errors
# fails or miscorrects, at a rate measured per error count with the decoder
# of itr_ref. The upper confidence limit of that rate is counted as 3
# corrections, which covers the few 2-position miscorrections, and every row
# with more than DECODED_MAX errors is counted as 3 corrections too.

# Miscorrected positions are taken as uniform on the row. Pairs of them share
# a bank or a flip queue as often as uniform pairs do in the measurement. The
# worst case instead puts all 3 on the queue under study.


def miscorrect_task(task):
    errors, index, count = task
    rng = np.random.default_rng([MISCORRECT_SEED, errors, index])
    contrib = np.array([ref.contrib(ref.HOR, j) for j in range(CODE_LEN)], dtype=np.int64)
    bank, queue = unit_maps_cached()
    result = {"wrong": 0, "fail": 0, "sizes": np.zeros(SLOTS + 1, dtype=np.int64),
              "pairs": 0, "bank_pairs": 0, "queue_pairs": 0,
              "bank_uniform": 0.0, "queue_uniform": 0.0}
    for _ in range(count):
        cols = np.sort(rng.choice(CODE_LEN, size=errors, replace=False))
        found = ref.decode(ref.HOR, int(np.bitwise_xor.reduce(contrib[cols])))
        if errors <= SLOTS:
            result["wrong"] += found != cols.tolist()
            continue
        if found is None:
            result["fail"] += 1
            continue
        result["sizes"][len(found)] += 1

        # Pairs of miscorrected positions that share a bank or a flip queue,
        # against the share of uniform pairs of the same row
        row = int(rng.integers(ref.ROWS))
        for first in range(len(found)):
            for second in range(first + 1, len(found)):
                result["pairs"] += 1
                result["bank_pairs"] += bank[row, found[first]] == bank[row, found[second]]
                result["queue_pairs"] += queue[row, found[first]] == queue[row, found[second]]
                result["bank_uniform"] += UNIFORM_PAIRS["bank"][row]
                result["queue_uniform"] += UNIFORM_PAIRS["queue"][row]
    return errors, result


MAPS = {}
UNIFORM_PAIRS = {}


def unit_maps_cached():
    if not MAPS:
        MAPS["bank"], MAPS["queue"] = unit_maps()
        for name, units in (("bank", BANKS), ("queue", QUEUES)):
            counts = column_counts(MAPS[name], units)
            UNIFORM_PAIRS[name] = (counts * (counts - 1)).sum(axis=1) / (CODE_LEN * (CODE_LEN - 1))
    return MAPS["bank"], MAPS["queue"]


def measure_decoder(cache, samples, jobs):
    path = os.path.join(cache, f"miscorrect_{samples}_{MISCORRECT_SEED}.npz")
    keys = ("wrong", "fail", "sizes", "pairs", "bank_pairs", "queue_pairs", "bank_uniform",
            "queue_uniform")
    if os.path.exists(path):
        with np.load(path) as saved:
            return {int(n): {key: saved[f"{key}_{n}"] for key in keys}
                    for n in saved["errors"]}
    tasks = []
    for errors in range(1, DECODED_MAX + 1):
        total = EXACT_SAMPLES if errors <= SLOTS else samples
        for index, start in enumerate(range(0, total, TASK_SAMPLES)):
            tasks.append((errors, index, min(TASK_SAMPLES, total - start)))
    unit_maps_cached()
    measured = {}
    with multiprocessing.get_context("fork").Pool(jobs) as pool:
        for errors, result in pool.imap_unordered(miscorrect_task, tasks):
            entry = measured.setdefault(errors, {key: 0 for key in keys})
            for key in keys:
                entry[key] = entry[key] + result[key]
    os.makedirs(cache, exist_ok=True)
    np.savez(path, errors=np.array(sorted(measured)),
             **{f"{key}_{n}": np.asarray(entry[key]) for n, entry in measured.items()
                for key in keys})
    return measure_decoder(cache, samples, jobs)


def wilson_upper(hits, trials, z=CONFIDENCE_Z):
    share = hits / trials
    centre = share + z * z / (2 * trials)
    spread = z * math.sqrt(share * (1 - share) / trials + z * z / (4 * trials * trials))
    return (centre + spread) / (1 + z * z / trials)


def binomial_pmf(size, ber, top):
    n = np.arange(top + 1)
    logs = (np.array([math.lgamma(size + 1) - math.lgamma(k + 1) - math.lgamma(size - k + 1)
                      for k in n]) + n * math.log(ber) + (size - n) * math.log1p(-ber))
    return np.exp(logs)


def correction_weights(ber, decoder, samples):
    """Probability that a row has 0 to 3 corrections, and the miscorrected share of it."""
    errors = binomial_pmf(CODE_LEN, ber, DECODED_MAX)
    weights = np.zeros(SLOTS + 1)
    weights[:SLOTS + 1] = errors[:SLOTS + 1]
    wrong = 0.0
    for n in range(SLOTS + 1, DECODED_MAX + 1):
        hits = int(np.sum(decoder[n]["sizes"]))
        wrong += errors[n] * wilson_upper(hits, samples)
    wrong += max(0.0, 1.0 - errors.sum())
    weights[SLOTS] += wrong
    weights[0] = max(0.0, 1.0 - weights[1:].sum())
    return weights, wrong


def hypergeometric(columns, positions):
    """P(k of positions distinct uniform columns of a row fall among columns of them)."""
    total = math.comb(CODE_LEN, positions)
    return np.array([math.comb(columns, k) * math.comb(CODE_LEN - columns, positions - k) / total
                     if k <= positions else 0.0 for k in range(SLOTS + 1)])


def row_pmfs(counts, weights, wrong, positions):
    """P(k corrections of a row reach a unit), by row and unit.

    With positions "uniform" miscorrected positions fall uniformly on the row.
    With "worst" all of them fall on the unit under study.
    """
    pmfs = np.zeros(counts.shape + (SLOTS + 1,))
    uniform = weights.copy()
    if positions == "worst":
        uniform[SLOTS] -= wrong
    cache = {}
    for index, columns in np.ndenumerate(counts):
        if columns not in cache:
            pmf = sum(uniform[c] * hypergeometric(int(columns), c) for c in range(SLOTS + 1))
            if positions == "worst":
                pmf[SLOTS] += wrong
            cache[columns] = pmf
        pmfs[index] = cache[columns]
    return pmfs


def pool_pmfs(pool, units):
    """Measured P(k corrections of a row reach a unit) over the decoded superframes."""
    pmfs = np.zeros((ref.ROWS, units, SLOTS + 1))
    for unit in range(units):
        hits = np.count_nonzero(pool == unit, axis=2)
        for k in range(SLOTS + 1):
            pmfs[:, unit, k] = np.count_nonzero(hits == k, axis=0)
    return pmfs / len(pool)


def step_pmfs(pmfs, engines, unit):
    steps = []
    for rows in step_rows(engines):
        pmf = np.array([1.0])
        for row in rows:
            pmf = np.convolve(pmf, pmfs[row, unit])
        steps.append(pmf)
    return steps


# =============================================================================
# Isolated queues
# =============================================================================

# Each bank FIFO and each flip queue is walked alone over the register state
# of run_batches in itr_sizing.py, with every request of a read step counted
# as arriving, also those that the other queue of the correction refuses.
# Until the first refusal anywhere, every queue of the coupled admission holds
# exactly what its own walk holds, so the first refusal of a superframe is
# also the first refusal of one walk. The sum over the walks of the chance of
# a first refusal therefore bounds the chance that the first half-iteration
# refuses anything. After a first refusal the coupled queues no longer follow
# the walks, and a queue that admitted less can take more a cycle later
# (its room is read on the count before the pop), so the expected refusals of
# the walks are the same figure counted with their repeats, not a proven bound
# on the coupled count. Later half-iterations are not covered.

# Requests of the cycle before enter the admission only through their sum
# with the occupancy, so they are held up to a cap some places above the
# depth. Refusals and the offers at or above every place up to the cap are
# exact. No arrival count is cut.


def offer_terms(steps_pmf, cap, depth):
    """Per step: requests, room refusals and offers at or above each place, by base place."""
    size = max(len(p) for p in steps_pmf)
    n = np.arange(size)
    base = np.arange(cap + 1)[:, None]
    room = np.maximum(0, depth - base)
    gap = np.maximum(0, np.arange(cap + 1)[None, :] - base)
    terms = []
    for pmf in steps_pmf:
        full = np.zeros(size)
        full[:len(pmf)] = pmf
        refused = (full * np.maximum(0, n - room)).sum(axis=1)
        above = np.zeros((cap + 1, cap + 1))
        for k in range(1, size):
            above += full[k] * np.maximum(0, k - gap)
        terms.append((full, refused, above))
    return terms


def bank_walk(steps_pmf, depth, push, cap):
    """Write-slot and room refusals of one bank FIFO, its first refusal and its offers."""
    shape = (depth + 1, push + 1, cap + 1)
    prob = np.zeros(shape)
    prob[0, 0, 0] = 1.0
    clean = prob.copy()
    port = room = first = 0.0
    above = np.zeros(cap + 1)
    for full, refused, offers in offer_terms(steps_pmf, cap, depth):
        n = np.arange(len(full))
        port += float(np.dot(full, np.maximum(0, n - push)))
        count, slots, prev = np.nonzero(prob)
        weight = prob[count, slots, prev]
        spare = clean[count, slots, prev]
        base = count + prev
        mass = np.bincount(base, weights=weight, minlength=cap + 1)
        room += float(np.dot(mass, refused))
        above += mass @ offers

        # Registers of the next step, for every request count
        live = full > 0
        arrivals = n[live]
        chance = full[live]
        count_next = count + slots - (count > 0)
        if count_next.max(initial=0) > depth:
            raise SystemExit("bank FIFO above its depth in the isolated walk")
        admitted = np.minimum(np.minimum(arrivals[None, :], push),
                              np.maximum(0, depth - base)[:, None])
        prev_next = np.minimum(arrivals[None, :], cap - count_next[:, None])
        index = np.ravel_multi_index(
            (np.broadcast_to(count_next[:, None], admitted.shape), admitted, prev_next),
            shape).ravel()
        moved = (weight[:, None] * chance[None, :]).ravel()
        start = spare[:, None] * chance[None, :]
        first += float(start[admitted < arrivals[None, :]].sum())
        kept = (start * (admitted == arrivals[None, :])).ravel()
        prob = np.bincount(index, weights=moved, minlength=prob.size).reshape(shape)
        clean = np.bincount(index, weights=kept, minlength=prob.size).reshape(shape)
    return port, room, first, above


def flip_walk(steps_pmf, depth, cap, lanes):
    """Room refusals of one flip queue, its first refusal and its offers.

    The level is the stored count plus the pushes of two cycles before.
    """
    pushes = min(depth, lanes)
    shape = (depth + 1, 2, pushes + 1, pushes + 1, cap + 1)
    prob = np.zeros(shape)
    prob[0, 0, 0, 0, 0] = 1.0
    clean = prob.copy()
    room = first = 0.0
    above = np.zeros(cap + 1)
    for full, refused, offers in offer_terms(steps_pmf, cap, depth):
        stored, phase, push_1, push_2, prev = np.nonzero(prob)
        weight = prob[stored, phase, push_1, push_2, prev]
        spare = clean[stored, phase, push_1, push_2, prev]
        base = stored + push_2 + prev
        mass = np.bincount(base, weights=weight, minlength=cap + 1)
        room += float(np.dot(mass, refused))
        above += mass @ offers

        # Registers of the next step, for every request count
        live = full > 0
        arrivals = np.arange(len(full))[live]
        chance = full[live]
        stored_next = stored + push_2 - phase
        phase_next = ((stored > 0) & (phase == 0)).astype(np.int64)
        level_next = stored_next + push_1
        if level_next.max(initial=0) > depth:
            raise SystemExit("flip queue above its depth in the isolated walk")
        admitted = np.minimum(arrivals[None, :], np.maximum(0, depth - base)[:, None])
        prev_next = np.minimum(arrivals[None, :], cap - level_next[:, None])
        index = np.ravel_multi_index(
            (np.broadcast_to(stored_next[:, None], admitted.shape),
             np.broadcast_to(phase_next[:, None], admitted.shape),
             admitted,
             np.broadcast_to(push_1[:, None], admitted.shape),
             prev_next), shape).ravel()
        moved = (weight[:, None] * chance[None, :]).ravel()
        start = spare[:, None] * chance[None, :]
        first += float(start[admitted < arrivals[None, :]].sum())
        kept = (start * (admitted == arrivals[None, :])).ravel()
        prob = np.bincount(index, weights=moved, minlength=prob.size).reshape(shape)
        clean = np.bincount(index, weights=kept, minlength=prob.size).reshape(shape)
    return room, first, above


def check_walks(trials=40, steps=40, seed=11):
    """The walks on fixed request counts against run_batches, refusals and offers."""
    rng = np.random.default_rng(seed)
    lanes = SLOTS * 8
    spread = np.arange(lanes)
    for trial in range(trials):
        depth = int(rng.integers(4, 14))
        push = int(rng.integers(2, 9))
        counts = rng.integers(0, lanes + 1, size=steps) * (rng.random(steps) < 0.5)
        pmfs = [np.eye(lanes + 1)[n] for n in counts]
        mask = spread[None, :] < counts[:, None]
        for kind in ("bank", "queue"):
            target = np.where(mask, 0, -1).astype(np.int8)
            other = np.where(mask, spread % (BANKS if kind == "queue" else QUEUES),
                             -1).astype(np.int8)
            bank_in, queue_in = (target, other) if kind == "bank" else (other, target)
            if kind == "bank":
                result = sizing.run_batches(bank_in[None], queue_in[None], np.ones(1, bool),
                                            "requests", depth, push, 63, 0)
                port, room, first, above = bank_walk(pmfs, depth, push, depth + TAIL_MARGIN)
                expect = (result["failed"][0], result["failed"][1], result["xq_hist"])
                found = (port, room, above)
            else:
                result = sizing.run_batches(bank_in[None], queue_in[None], np.ones(1, bool),
                                            "requests", 63, lanes, depth, 0)
                room, first, above = flip_walk(pmfs, depth, depth + TAIL_MARGIN, lanes)
                expect = (0, result["failed"][3], result["fq_hist"])
                found = (0, room, above)
            tail = np.cumsum(expect[2][::-1])[::-1][:len(found[2])]
            refused = expect[0] + expect[1] > 0
            if (abs(found[0] - expect[0]) > 1e-9 or abs(found[1] - expect[1]) > 1e-9
                    or np.abs(found[2] - tail).max() > 1e-9 or abs(first - refused) > 1e-9):
                raise SystemExit(f"FAIL: {kind} walk differs from run_batches in trial {trial}")
    return trials


# =============================================================================
# Runs
# =============================================================================

# Row distributions are inherited by the forked workers
ROW_PMFS = {}


def walk_task(task):
    label, engines, kind, unit, depth, push = task
    steps_pmf = step_pmfs(ROW_PMFS[label][kind], engines, unit)
    if kind == "bank":
        port, room, first, above = bank_walk(steps_pmf, depth, push, depth + TAIL_MARGIN)
        return task, np.array([port, room, 0.0]), first, above
    room, first, above = flip_walk(steps_pmf, depth, depth + TAIL_MARGIN, SLOTS * engines)
    return task, np.array([0.0, 0.0, room]), first, above


def walk_tasks(label, engines, xq_depth, push, fq_depth):
    tasks = [(label, engines, "bank", unit, xq_depth, push) for unit in range(BANKS)]
    tasks += [(label, engines, "queue", unit, fq_depth, 0) for unit in range(QUEUES)]
    return tasks


def run_walks(tasks, jobs):
    """Refusals by check, first refusals and offers at or above each place, over the units.

    Keyed by (label, engines, kind, depth, push), push 0 for the flip queues.
    """
    totals = {}
    with multiprocessing.get_context("fork").Pool(jobs) as pool:
        for task, refused, first, above in pool.imap_unordered(walk_task, tasks, chunksize=2):
            key = (task[0], task[1], task[2], task[4], task[5])
            entry = totals.setdefault(key, {"refused": np.zeros(len(CHECKS)), "first": 0.0,
                                            "above": np.zeros(len(above))})
            entry["refused"] += refused
            entry["first"] += first
            entry["above"] += above
    return totals


def figures(totals, label, engines, xq_depth, push, fq_depth):
    """Expected refusals by check, and the bound on a superframe with a refusal."""
    bank = totals[label, engines, "bank", xq_depth, push]
    queue = totals[label, engines, "queue", fq_depth, 0]
    return bank["refused"] + queue["refused"], bank["first"] + queue["first"]


def row_tables(ber, decoder, samples, bank_cols, queue_cols):
    weights, wrong = correction_weights(ber, decoder, samples)
    for positions in ("uniform", "worst"):
        ROW_PMFS["exact", ber, positions] = {
            "bank": row_pmfs(bank_cols, weights, wrong, positions),
            "queue": row_pmfs(queue_cols, weights, wrong, positions)}
    return weights, wrong


def landing_limits(engines):
    """Largest depths that still land within the half-iteration at the largest drain."""
    left = sizing.offer_left(engines, DRAIN_MAX[engines])
    return left - sizing.XQ_LAND_LAT + 1, (left - sizing.FQ_LAND_LAT) // sizing.FLIP_CYCLES + 1


# =============================================================================
# Report
# =============================================================================


def print_decoder(decoder, samples):
    print(f"\nDecoder on random error patterns of one row ({EXACT_SAMPLES} each up to "
          f"{SLOTS} errors, {samples} each above)")
    print("errors  wrong  failed  miscorrected 1/2/3  upper limit  same bank  same queue")
    for n in sorted(decoder):
        entry = decoder[n]
        if n <= SLOTS:
            print(f"{n:6d} {int(entry['wrong']):6d}")
            continue
        sizes = entry["sizes"]
        pairs = int(entry["pairs"])
        ratio = ""
        if pairs:
            ratio = (f"{int(entry['bank_pairs'])}/{entry['bank_uniform']:.0f}  "
                     f"{int(entry['queue_pairs'])}/{entry['queue_uniform']:.0f}")
        print(f"{n:6d} {'':>6} {int(entry['fail']):7d}  "
              f"{'/'.join(str(int(v)) for v in sizes[1:]):>18}  "
              f"{wilson_upper(int(sizes.sum()), samples):11.2e}  {ratio}")
    print("Pairs of miscorrected positions of one row sharing a bank or a flip queue, "
          "measured/expected of uniform positions")


def print_table(totals, label, engine_list, sizes, worst=None):
    print("DEC_ENGINES  XQ_PUSH_MAX  SX_XQ_DEPTH  SX_FQ_DEPTH  drain  OFFER_LEFT  "
          "write slots    XQ room    FQ room        sum  refusing  target"
          + ("  worst case" if worst else ""))
    for engines in engine_list:
        args = (engines, sizes["xq"][engines], sizes["push"][engines], sizes["fq"][engines])
        refused, first = figures(totals, label, *args)
        line = (f"{engines:11d} {sizes['push'][engines]:12d} {sizes['xq'][engines]:12d} "
                f"{sizes['fq'][engines]:12d} {sizes['drain'][engines]:6d} "
                f"{sizing.offer_left(engines, sizes['drain'][engines]):11d} "
                + " ".join(f"{v:10.2e}" for v in refused)
                + f" {refused.sum():10.2e} {first:9.2e}"
                + f"  {'met' if refused.sum() < TARGET else 'missed':>6}")
        if worst:
            line += f"  {figures(totals, worst, *args)[0].sum():10.2e}"
        print(line)


def print_margins(totals, label, engine_list, sizes):
    """Smallest value of each size whose bound stays below the target, the others as given.

    Until its first refusal a smaller queue holds what the larger one holds, so
    its chance of a refusal is at most the offers of the larger one at or above
    its depth, or at or above its write slots.
    """
    print("\nSmallest XQ_PUSH_MAX, SX_XQ_DEPTH and SX_FQ_DEPTH that each keep the chance of a "
          f"refusal below {TARGET:g} with the other two as given, and the largest depths that "
          "land at the largest drain")
    print("DEC_ENGINES  XQ_PUSH_MAX  SX_XQ_DEPTH  SX_FQ_DEPTH  drain  XQ limit  FQ limit")
    for engines in engine_list:
        xq_depth, push, fq_depth = (sizes[key][engines] for key in ("xq", "push", "fq"))
        bank = totals[label, engines, "bank", xq_depth, push]
        queue = totals[label, engines, "queue", fq_depth, 0]
        pmfs = [p for unit in range(BANKS)
                for p in step_pmfs(ROW_PMFS[label]["bank"], engines, unit)]
        cells = []
        smallest = push
        for limit in range(push, 0, -1):
            port = sum(float(np.dot(p, np.maximum(0, np.arange(len(p)) - limit))) for p in pmfs)
            if port + bank["refused"][1] + queue["refused"][2] >= TARGET:
                break
            smallest = limit
        cells.append(smallest)
        for entry, depth, other in ((bank, xq_depth, bank["refused"][0] + queue["refused"][2]),
                                    (queue, fq_depth, bank["refused"][:2].sum())):
            smallest = depth
            for value in range(depth, 0, -1):
                if entry["above"][value] + other >= TARGET:
                    break
                smallest = value
            cells.append(smallest)
        limits = landing_limits(engines)
        print(f"{engines:11d} {cells[0]:12d} {cells[1]:12d} {cells[2]:12d} "
              f"{DRAIN_MAX[engines]:6d} {limits[0]:9d} {limits[1]:9d}")


def draw_files(cache):
    """Saved draws grouped by DEC_ENGINES and sizes, every seed of a group summed."""
    groups = {}
    for path in sorted(glob.glob(os.path.join(cache, "draws_e*_x*_p*_f*_n*_s*.npz"))):
        fields = os.path.basename(path)[len("draws_"):-len(".npz")].split("_")
        values = {field[0]: int(field[1:]) for field in fields}
        key = (values["e"], values["x"], values["p"], values["f"])
        with np.load(path) as saved:
            part = {name: saved[name] for name in ("draws", "failed", "refused_superframes",
                                                   "xq_chunks", "fq_chunks", "chunk")
                    if name in saved}
        part["seeds"] = [values["s"]]
        if key not in groups:
            groups[key] = part
            continue
        group = groups[key]
        if int(group["chunk"]) != int(part["chunk"]):
            raise SystemExit(f"{path}: chunks of {int(part['chunk'])} draws, not "
                             f"{int(group['chunk'])}")
        group["draws"] = group["draws"] + part["draws"]
        group["failed"] = group["failed"] + part["failed"]
        group["seeds"] += part["seeds"]
        for name in ("xq_chunks", "fq_chunks"):
            group[name] = np.concatenate([group[name], part[name]])
        if "refused_superframes" in group and "refused_superframes" in part:
            group["refused_superframes"] = group["refused_superframes"] + \
                part["refused_superframes"]
        else:
            group.pop("refused_superframes", None)
    return sorted(groups.items())


def print_validation(totals, found):
    print("\nDrawn first half-iterations against the walks, per superframe. The walks take "
          "the rows of the decoded superframes, as the draws do, and the exact rows. The "
          "error of a drawn figure is its standard error over chunks of draws, and at least "
          "the Poisson error of the count that the walk expects. Offers at or above "
          "successive places are nested, so their z values are not independent.")
    worst = []
    exact = ("exact", 1e-3, "uniform")
    for (engines, xq_depth, push, fq_depth), saved in found:
        draws = int(saved["draws"])
        failed = saved["failed"]
        refusing = int(saved["refused_superframes"]) if "refused_superframes" in saved else None
        chunks = {"bank": saved["xq_chunks"], "queue": saved["fq_chunks"]}
        chunk = int(saved["chunk"])
        pool, pool_first = figures(totals, "pool", engines, xq_depth, push, fq_depth)
        walk, walk_first = figures(totals, exact, engines, xq_depth, push, fq_depth)
        measured = np.array([failed[0], failed[1], failed[3]])
        print(f"\nDEC_ENGINES {engines}, XQ_PUSH_MAX {push}, SX_XQ_DEPTH {xq_depth}, "
              f"SX_FQ_DEPTH {fq_depth}, {draws} draws (seeds "
              + ", ".join(str(s) for s in saved["seeds"]) + ")")
        print("  check             drawn count  drawn  walk on decoded rows  walk on exact rows")
        for name, count, by_pool, by_exact in zip(CHECKS, measured, pool, walk):
            print(f"  {name:17s} {int(count):11d} {count / draws:6.1e} {by_pool:21.2e} "
                  f"{by_exact:19.2e}")
        if refusing is not None:
            print(f"  {'draws refusing':17s} {refusing:11d} {refusing / draws:6.1e} "
                  f"{pool_first:21.2e} {walk_first:19.2e}")
        for kind, depth, push_key, title in (("bank", xq_depth, push, "bank FIFO"),
                                             ("queue", fq_depth, 0, "flip queue")):
            by_pool = totals["pool", engines, kind, depth, push_key]["above"]
            by_exact = totals[exact, engines, kind, depth, push_key]["above"]
            tails = np.cumsum(chunks[kind][:, ::-1], axis=1)[:, ::-1] / chunk
            mean = tails.mean(axis=0)
            size = min(len(mean), len(by_pool))
            error = np.maximum(tails.std(axis=0, ddof=1)[:size] / math.sqrt(len(tails)),
                               np.sqrt(by_pool[:size] / draws))
            top = int(np.nonzero(mean)[0].max(initial=0))
            print(f"  {title} offers at or above")
            print("  place  drawn count      drawn      error  walk on decoded rows      z  "
                  "walk on exact rows")
            for place in range(max(1, top - 11), min(top + 3, size)):
                score = (mean[place] - by_pool[place]) / error[place]
                count = int(round(mean[place] * draws))
                if count >= SUMMARY_COUNT:
                    worst.append((abs(score), score, engines, title, place, count))
                print(f"  {place:5d} {count:12d} {mean[place]:10.3e} "
                      f"{error[place]:10.1e} {by_pool[place]:21.3e} {score:6.1f} "
                      f"{by_exact[place]:19.3e}")
    if worst:
        _, score, engines, title, place, count = max(worst)
        print(f"\nLargest |z| where the draws have at least {SUMMARY_COUNT} offers: {score:.1f} "
              f"(DEC_ENGINES {engines}, {title} at or above {place}, {count} offers), "
              f"{sum(1 for w in worst if w[0] > 2)} of {len(worst)} such places above 2")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--engines", default="2,3,4,5,6,7,8")
    parser.add_argument("--ber", default=BERS, help="bit error rates, the first one sized")
    sizing.add_size_options(parser)
    parser.add_argument("--samples", type=int, default=SAMPLES,
                        help="decoded rows per error count above 3")
    parser.add_argument("--cache", default="build/itr_sizing")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--validate", action="store_true",
                        help="also run the earlier sizes and compare with the drawn "
                             "half-iterations saved in the cache")
    parser.add_argument("--superframes", type=int, default=20000,
                        help="decoded superframes of the cached streams for --validate")
    parser.add_argument("--seed", type=int, default=2026)
    args = parser.parse_args()
    engine_list = [int(v) for v in args.engines.split(",")]
    bers = [float(v) for v in args.ber.split(",")]
    walked = bers + [VALIDATE_BER] if args.validate and VALIDATE_BER not in bers else bers
    sizes = sizing.sizes_from(args, engine_list)
    started = time.time()

    # Walks against the reference queues, decoder and rows
    print(f"Walks equal run_batches on {check_walks()} fixed request sequences per queue type")
    decoder = measure_decoder(args.cache, args.samples, args.jobs)
    if any(int(decoder[n]["wrong"]) for n in range(1, SLOTS + 1)):
        print("FAIL: a row with at most 3 errors was not corrected exactly")
        return 1
    print_decoder(decoder, args.samples)
    bank, queue = unit_maps_cached()
    bank_cols = column_counts(bank, BANKS)
    queue_cols = column_counts(queue, QUEUES)
    print("\nShare of rows with 1/2/3 corrections in the first half-iteration, miscorrected "
          "share (counted as 3) and mean")
    for ber in walked:
        weights, wrong = row_tables(ber, decoder, args.samples, bank_cols, queue_cols)
        print(f"  BER {ber:g}: " + "/".join(f"{w:.5f}" for w in weights[1:])
              + f", {wrong:.2e}, {np.dot(np.arange(SLOTS + 1), weights):.4f}")

    # Walks at the given sizes, the earlier sizes and the sizes of the saved draws
    tasks = []
    for ber in bers:
        for engines in engine_list:
            for positions in ("uniform", "worst") if ber == bers[0] else ("uniform",):
                tasks += walk_tasks(("exact", ber, positions), engines, sizes["xq"][engines],
                                    sizes["push"][engines], sizes["fq"][engines])
    found = []
    if args.validate:
        path = os.path.join(args.cache, f"stream_{VALIDATE_BER:g}_{args.seed}.npz")
        if not os.path.exists(path):
            print(f"FAIL: no decoded streams in {path}")
            return 1
        corrections = sizing.load_streams(path, VALIDATE_BER, args.seed, args.superframes,
                                          args.jobs)
        fractions = sizing.row_counts(corrections, args.superframes)[0]
        print(f"  {args.superframes} decoded superframes at BER {VALIDATE_BER:g}: "
              + "/".join(f"{w:.5f}" for w in fractions[1:])
              + f", {np.dot(np.arange(SLOTS + 1), fractions):.4f}")
        bank_pool, queue_pool = sizing.row_pool(corrections, args.superframes)
        del corrections
        ROW_PMFS["pool"] = {"bank": pool_pmfs(bank_pool, BANKS),
                            "queue": pool_pmfs(queue_pool, QUEUES)}
        del bank_pool, queue_pool
        found = draw_files(args.cache)
        if not found:
            print(f"FAIL: no drawn half-iterations in {args.cache}")
            return 1
        for engines in engine_list:
            tasks += walk_tasks(("exact", VALIDATE_BER, "uniform"), engines, OLD_SIZES["xq"],
                                OLD_SIZES["push"][engines], OLD_SIZES["fq"])
        for key, _ in found:
            for label in ("pool", ("exact", VALIDATE_BER, "uniform")):
                tasks += walk_tasks(label, *key)
    unique = list(dict.fromkeys(tasks))
    totals = run_walks(unique, args.jobs)
    print(f"\n{len(unique)} queue walks done after {time.time() - started:.0f} s")

    # Figures
    print("\nExpected refusals per superframe in the first half-iteration by check and "
          "their sum, and the chance that a superframe refuses any (refusing), each summed "
          f"over the isolated queues, target below {TARGET:g}. Worst case puts every "
          "miscorrected position on the queue under study.")
    missed = []
    for ber in bers:
        print(f"\nBER {ber:g}")
        worst = ("exact", ber, "worst") if ber == bers[0] else None
        print_table(totals, ("exact", ber, "uniform"), engine_list, sizes, worst)
        for engines in engine_list:
            refused, _ = figures(totals, ("exact", ber, "uniform"), engines,
                                 sizes["xq"][engines], sizes["push"][engines],
                                 sizes["fq"][engines])
            if refused.sum() >= TARGET:
                missed.append((ber, engines))
    print_margins(totals, ("exact", bers[0], "uniform"), engine_list, sizes)
    if args.validate:
        old = {"xq": {e: OLD_SIZES["xq"] for e in engine_list},
               "fq": {e: OLD_SIZES["fq"] for e in engine_list},
               "push": {e: OLD_SIZES["push"][e] for e in engine_list},
               "drain": {e: OLD_SIZES["drain"] for e in engine_list}}
        print(f"\nEarlier sizes at BER {VALIDATE_BER:g}")
        print_table(totals, ("exact", VALIDATE_BER, "uniform"), engine_list, old)
        print_validation(totals, found)
    print(f"\nrun time {time.time() - started:.0f} s")
    if missed:
        print("FAIL: target missed at " + ", ".join(f"BER {b:g} DEC_ENGINES {e}"
                                                    for b, e in missed))
        return 1
    return 0


if __name__ == "__main__":
    raise SystemExit(main())
