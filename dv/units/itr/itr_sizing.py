#!/usr/bin/env python3
# =============================================================================
# itr_sizing.py : correction queue sizing of the sx_itr admission
# =============================================================================

import argparse
import math
import multiprocessing
import os
import re
import time

import numpy as np

import itr_ref as ref

# =============================================================================
# Constants
# =============================================================================

HALVES        = 12
SLOTS         = 3
BANKS         = 16
QUEUES        = 32
BLOCK_ROWS    = ref.ROWS // 2
RANK_LAT      = 19
FLIP_CYCLES   = 2
XQ_LAND_LAT   = 6
FQ_LAND_LAT   = 6
TARGET        = 5e-11
HIST_SIZE     = 64
FIT_MIN_COUNT = 10
FIT_BINS      = 5
ANCHOR_COUNT  = 50
CHUNK         = 4000

PARAMS_PATH   = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "..",
                             "rtl", "include", "sx_params.vh")
SIZE_TABLES   = {"push": "SX_XQ_PUSH_TABLE", "xq": "SX_XQ_DEPTH_TABLE",
                 "fq": "SX_FQ_DEPTH_TABLE", "drain": "SX_HALF_DRAIN_TABLE"}

# Columns of a correction record
COL_SUPERFRAME, COL_HALF, COL_ROW, COL_SLOT, COL_BANK, COL_QUEUE = range(6)

CHECKS = ("bank FIFO ports", "bank FIFO room", "flip queue ports", "flip queue room")


def read_steps(engines):
    return 2 * -(-BLOCK_ROWS // engines)


def offer_left(engines, drain):
    half = -(-ref.ROWS // engines) + drain
    return half - (read_steps(engines) - 1) - RANK_LAT


# =============================================================================
# Sizes by DEC_ENGINES
# =============================================================================


def param_tables(path=PARAMS_PATH):
    """Per-engine-count tables of sx_params.vh, byte k - 1 holding DEC_ENGINES k."""
    with open(path) as file:
        text = file.read()
    tables = {}
    for key, name in SIZE_TABLES.items():
        match = re.search(r"localparam\s*\[63:0\]\s*" + name + r"\s*=\s*\{([^}]*)\}", text)
        if match is None:
            raise SystemExit(f"{name} not found in {path}")
        values = [int(v) for v in re.findall(r"8'd(\d+)", match.group(1))]
        if len(values) != 8:
            raise SystemExit(f"{name} in {path} has {len(values)} bytes, not 8")
        tables[key] = {engines: values[8 - engines] for engines in range(1, 9)}
    return tables


def engine_values(option, engine_list, table):
    """An option given as one value or one per engine count, else the table."""
    if not option:
        return {engines: table[engines] for engines in engine_list}
    values = [int(v) for v in option.split(",")]
    if len(values) == 1:
        return {engines: values[0] for engines in engine_list}
    if len(values) != len(engine_list):
        raise SystemExit(f"{option}: {len(values)} values for {len(engine_list)} engine counts")
    return dict(zip(engine_list, values))


def add_size_options(parser):
    for name, what in (("xq", "bank FIFO depth"), ("fq", "flip queue depth"),
                       ("xq-push", "bank FIFO write slots"), ("drain", "half-iteration drain")):
        parser.add_argument(f"--{name}", default="",
                            help=f"{what}, one value or one per engine count; "
                                 "the sx_params.vh table when empty")


def sizes_from(args, engine_list):
    tables = param_tables()
    return {key: engine_values(getattr(args, key.replace("push", "xq_push")), engine_list,
                               tables[key])
            for key in ("xq", "fq", "push", "drain")}


def max_halves(engines):
    return 2 * min(6, engines)


# =============================================================================
# Correction streams
# =============================================================================


def superframe_corrections(task):
    """Corrections of one superframe in schedule order, without refusals."""
    ber, seed, index = task
    rng = np.random.default_rng([seed, index])
    hor, slp = ref.syndromes(ref.random_errors(rng, ber))
    syn = [hor, slp]
    records = []
    for half in range(HALVES):
        code = half % 2
        snapshot = list(syn[code])
        for row in range(ref.ROWS):
            if snapshot[row] == 0:
                continue
            cols = ref.decode(code, snapshot[row])
            if not cols:
                continue
            for slot, j in enumerate(cols):
                i = row if code == ref.HOR else ref.hor_row(row, j)
                r = ref.slope_row(i, j)
                syn[ref.HOR][i] ^= ref.contrib(ref.HOR, j)
                syn[ref.SLP][r] ^= ref.contrib(ref.SLP, 1019 - j)
                cross = r if code == ref.HOR else i
                queue = ref.flip_queue(ref.data_address(i, j)[0])
                records.append((index, half, row, slot, cross % BANKS, queue))
    return np.array(records, dtype=np.int32).reshape(-1, 6)


def load_streams(path, ber, seed, superframes, jobs):
    """Cached streams, extended when the cache holds fewer superframes."""
    corrections = np.zeros((0, 6), dtype=np.int32)
    have = 0
    if os.path.exists(path):
        with np.load(path) as cache:
            if float(cache["ber"]) == ber and int(cache["seed"]) == seed:
                corrections = cache["corr"]
                have = int(cache["superframes"])
    if have < superframes:
        tasks = [(ber, seed, index) for index in range(have, superframes)]
        with multiprocessing.Pool(jobs) as pool:
            parts = pool.map(superframe_corrections, tasks, chunksize=16)
        corrections = np.concatenate([corrections] + parts)
        have = superframes
        os.makedirs(os.path.dirname(path) or ".", exist_ok=True)
        np.savez(path, corr=corrections, ber=ber, seed=seed, superframes=have)
    return corrections[corrections[:, COL_SUPERFRAME] < superframes]


def row_counts(corrections, superframes):
    """Per half, the fraction of row reads with 0 to 3 corrections."""
    counts = np.zeros((HALVES, SLOTS + 1))
    if len(corrections):
        half_index = corrections[:, COL_SUPERFRAME] * HALVES + corrections[:, COL_HALF]
        key = half_index * ref.ROWS + corrections[:, COL_ROW]
        rows, per_row = np.unique(key, return_counts=True)
        halves = (rows // ref.ROWS) % HALVES
        np.add.at(counts, (halves, per_row), 1)
    counts[:, 0] = superframes * ref.ROWS - counts[:, 1:].sum(axis=1)
    return counts / (superframes * ref.ROWS)


# =============================================================================
# Admission and queues, vectorized over (superframe, half-iteration)
# =============================================================================


def run_batches(bank_in, queue_in, first, rule, xq_depth, xq_push, fq_depth, fq_push):
    """Queues of a batch of half-iterations, every row of a step offered at once."""
    size, steps, lanes = bank_in.shape

    # Registers
    xq_count = np.zeros((size, BANKS), dtype=np.int32)
    xq_slots = np.zeros((size, BANKS), dtype=np.int32)
    fq_level = np.zeros((size, QUEUES), dtype=np.int32)
    fq_stored = np.zeros((size, QUEUES), dtype=np.int32)
    fq_phase = np.zeros((size, QUEUES), dtype=bool)
    fq_push_1 = np.zeros((size, QUEUES), dtype=np.int32)
    fq_push_2 = np.zeros((size, QUEUES), dtype=np.int32)
    bank_prev = np.zeros((size, BANKS), dtype=np.int32)
    queue_prev = np.zeros((size, QUEUES), dtype=np.int32)

    # Results
    result = {
        "refused": np.zeros(size, dtype=np.int64),
        "failed": np.zeros(len(CHECKS), dtype=np.int64),
        "xq_hist": np.zeros(HIST_SIZE, dtype=np.int64),
        "fq_hist": np.zeros(HIST_SIZE, dtype=np.int64),
        "xq_hist_later": np.zeros(HIST_SIZE, dtype=np.int64),
        "fq_hist_later": np.zeros(HIST_SIZE, dtype=np.int64),
        "bank_load": np.zeros(lanes + 1, dtype=np.int64),
        "peak": np.zeros(2, dtype=np.int64),
        "overflow": np.zeros(2, dtype=np.int64),
    }
    bank_ids = np.arange(BANKS, dtype=np.int8)
    queue_ids = np.arange(QUEUES, dtype=np.int8)
    idle = np.full((size, lanes), -1, dtype=np.int8)

    for t in range(steps + 4):
        bank = bank_in[:, t, :] if t < steps else idle
        queue = queue_in[:, t, :] if t < steps else idle
        valid = bank >= 0
        bank_hot = bank[:, :, None] == bank_ids
        queue_hot = queue[:, :, None] == queue_ids
        bank_seen = np.cumsum(bank_hot, axis=1, dtype=np.int32)
        queue_seen = np.cumsum(queue_hot, axis=1, dtype=np.int32)
        bank_req = bank_seen[:, -1, :]
        queue_req = queue_seen[:, -1, :]
        bank_index = np.maximum(bank, 0).astype(np.int64)
        queue_index = np.maximum(queue, 0).astype(np.int64)

        # Ranks among the earlier valid lanes
        bank_rank = np.take_along_axis(bank_seen, bank_index[:, :, None], axis=2)[:, :, 0]
        queue_rank = np.take_along_axis(queue_seen, queue_index[:, :, None], axis=2)[:, :, 0]
        bank_rank -= valid
        queue_rank -= valid

        # Admission on cycle-old occupancies
        count = np.take_along_axis(xq_count, bank_index, axis=1)
        level = np.take_along_axis(fq_level, queue_index, axis=1)
        if rule == "requests":
            xq_pos = count + np.take_along_axis(bank_prev, bank_index, axis=1) + bank_rank
            fq_pos = level + np.take_along_axis(queue_prev, queue_index, axis=1) + queue_rank
            fq_port = np.ones_like(valid)
        else:
            xq_pos = count + xq_push + bank_rank
            fq_pos = level + fq_push + queue_rank
            fq_port = queue_rank < fq_push
        checks = (bank_rank < xq_push, xq_pos < xq_depth, fq_port, fq_pos < fq_depth)
        admit = valid.copy()
        for index, passed in enumerate(checks):
            result["failed"][index] += np.count_nonzero(valid & ~passed)
            admit &= passed
        result["refused"] += np.count_nonzero(valid & ~admit, axis=1)

        # Offer statistics
        result["xq_hist"] += np.bincount(np.minimum(xq_pos[valid], HIST_SIZE - 1),
                                         minlength=HIST_SIZE)
        result["fq_hist"] += np.bincount(np.minimum(fq_pos[valid], HIST_SIZE - 1),
                                         minlength=HIST_SIZE)
        later = valid & ~first[:, None]
        result["xq_hist_later"] += np.bincount(np.minimum(xq_pos[later], HIST_SIZE - 1),
                                               minlength=HIST_SIZE)
        result["fq_hist_later"] += np.bincount(np.minimum(fq_pos[later], HIST_SIZE - 1),
                                               minlength=HIST_SIZE)
        if t < steps:
            result["bank_load"] += np.bincount(bank_req[first].ravel(), minlength=lanes + 1)
        bank_prev = bank_req
        queue_prev = queue_req

        # Bank FIFO: slots up to the highest admitted rank, pushed a cycle later
        pop = xq_count > 0
        xq_count = xq_count + xq_slots - pop
        slot_rank = np.where(admit, bank_rank + 1, 0)
        xq_slots = (bank_hot * slot_rank[:, :, None]).max(axis=1)

        # Flip queue: level from the push, storage a cycle later
        pop = fq_phase
        request = (fq_stored > 0) & ~fq_phase
        fq_level = fq_level + fq_push_1 - pop
        fq_stored = fq_stored + fq_push_2 - pop
        fq_phase = request
        fq_push_2 = fq_push_1
        fq_push_1 = (queue_hot & admit[:, :, None]).sum(axis=1, dtype=np.int32)

        result["peak"] = np.maximum(result["peak"],
                                    [xq_count.max(initial=0), fq_level.max(initial=0)])
        result["overflow"] += [np.count_nonzero(xq_count > xq_depth),
                               np.count_nonzero(fq_level > fq_depth)]
    return result


def simulate(corrections, superframes, engines, rule, xq_depth, xq_push, fq_depth, fq_push):
    halves = max_halves(engines)
    taken = corrections[corrections[:, COL_HALF] < halves]
    batches, batch = np.unique(taken[:, COL_SUPERFRAME] * HALVES + taken[:, COL_HALF],
                               return_inverse=True)
    steps = read_steps(engines)
    lanes = SLOTS * engines

    # Lanes of every read step
    row = taken[:, COL_ROW]
    step = 2 * ((row % BLOCK_ROWS) // engines) + row // BLOCK_ROWS
    lane = SLOTS * ((row % BLOCK_ROWS) % engines) + taken[:, COL_SLOT]

    # Batches of half-iterations, to bound memory
    total = {}
    refused = np.zeros(len(batches), dtype=np.int64)
    for start in range(0, len(batches), CHUNK):
        stop = min(start + CHUNK, len(batches))
        pick = (batch >= start) & (batch < stop)
        bank_in = np.full((stop - start, steps, lanes), -1, dtype=np.int8)
        queue_in = np.full((stop - start, steps, lanes), -1, dtype=np.int8)
        bank_in[batch[pick] - start, step[pick], lane[pick]] = taken[pick, COL_BANK]
        queue_in[batch[pick] - start, step[pick], lane[pick]] = taken[pick, COL_QUEUE]
        first = batches[start:stop] % HALVES == 0
        result = run_batches(bank_in, queue_in, first, rule, xq_depth, xq_push, fq_depth, fq_push)
        refused[start:stop] = result.pop("refused")
        for key, value in result.items():
            if key == "peak":
                total[key] = np.maximum(total.get(key, 0), value)
            else:
                total[key] = total.get(key, 0) + value

    total["corrections"] = len(taken)
    total["refused"] = int(refused.sum())
    total["superframes"] = len(np.unique(batches[refused > 0] // HALVES))
    total["per_half"] = np.bincount(batches % HALVES, weights=refused,
                                    minlength=HALVES).astype(np.int64)
    return total


# Streams are inherited by the forked workers rather than sent with each task
STREAMS = {}


def simulate_task(task):
    return simulate(STREAMS["corrections"], *task)


# =============================================================================
# First half-iterations drawn row by row from the cached superframes
# =============================================================================

# Rows of the first half-iteration are independent, so row i of a drawn
# superframe is row i of a random cached one. This reaches tails that the
# decoded streams alone cannot.


def row_pool(corrections, superframes):
    taken = corrections[corrections[:, COL_HALF] == 0]
    place = (taken[:, COL_SUPERFRAME], taken[:, COL_ROW], taken[:, COL_SLOT])
    bank = np.full((superframes, ref.ROWS, SLOTS), -1, dtype=np.int8)
    queue = np.full((superframes, ref.ROWS, SLOTS), -1, dtype=np.int8)
    bank[place] = taken[:, COL_BANK]
    queue[place] = taken[:, COL_QUEUE]
    return bank, queue


def resample_task(task):
    engines, seed, count, xq_depth, xq_push, fq_depth = task
    bank_pool, queue_pool = STREAMS["pool"]
    rng = np.random.default_rng(seed)
    source = rng.integers(0, len(bank_pool), size=(count, ref.ROWS))
    rows = np.arange(ref.ROWS)
    step = 2 * ((rows % BLOCK_ROWS) // engines) + rows // BLOCK_ROWS
    engine = (rows % BLOCK_ROWS) % engines
    shape = (count, read_steps(engines), SLOTS * engines)
    bank_in = np.full(shape, -1, dtype=np.int8)
    queue_in = np.full(shape, -1, dtype=np.int8)
    for slot in range(SLOTS):
        bank_in[:, step, SLOTS * engine + slot] = bank_pool[source, rows, slot]
        queue_in[:, step, SLOTS * engine + slot] = queue_pool[source, rows, slot]
    first = np.ones(count, dtype=bool)
    result = run_batches(bank_in, queue_in, first, "requests", xq_depth, xq_push, fq_depth, 0)
    result["refused_superframes"] = np.count_nonzero(result["refused"])
    result["refused"] = result["refused"].sum()
    return result


def resample(corrections, superframes, engines, draws, seed, jobs, xq_depth, xq_push,
             fq_depth):
    STREAMS["pool"] = row_pool(corrections, superframes)
    tasks = [(engines, [seed, engines, index], min(CHUNK, draws - start), xq_depth, xq_push,
              fq_depth) for index, start in enumerate(range(0, draws, CHUNK))]
    total = {}
    chunks = {"xq_chunks": [], "fq_chunks": []}
    with multiprocessing.get_context("fork").Pool(jobs) as pool:
        for result in pool.imap_unordered(resample_task, tasks):
            chunks["xq_chunks"].append(result["xq_hist"])
            chunks["fq_chunks"].append(result["fq_hist"])
            for key, value in result.items():
                if key == "peak":
                    total[key] = np.maximum(total.get(key, 0), value)
                else:
                    total[key] = total.get(key, 0) + value
    del STREAMS["pool"]
    total.update({key: np.array(value) for key, value in chunks.items()})
    return total


# =============================================================================
# Analytic tails
# =============================================================================


def poisson_pmf(lam, size):
    n = np.arange(size)
    logs = n * math.log(lam) - lam - np.array([math.lgamma(k + 1) for k in n])
    return np.exp(logs)


def compound_pmf(fractions, rows):
    """Requests to one bank in one step of rows reads, rows independent."""
    thin = np.array([15 / 16, 1 / 16])
    per_row = np.zeros(SLOTS + 1)
    power = np.array([1.0])
    for fraction in fractions:
        per_row[:len(power)] += fraction * power
        power = np.convolve(power, thin)
    pmf = np.array([1.0])
    for _ in range(rows):
        pmf = np.convolve(pmf, per_row)
    return pmf


def excess(pmf, limit):
    n = np.arange(len(pmf))
    return float(np.sum(np.maximum(n - limit, 0) * pmf))


def step_pmfs(fractions, engines, model):
    """(steps per half-iteration, pmf of requests to one bank) for full and short steps."""
    full = 2 * (BLOCK_ROWS // engines)
    part = BLOCK_ROWS % engines
    mean = float(np.dot(np.arange(SLOTS + 1), fractions))
    pmfs = []
    for rows, count in ((engines, full), (part, 2)):
        if rows == 0 or mean == 0:
            continue
        if model == "poisson":
            pmfs.append((count, poisson_pmf(rows * mean / BANKS, 4 * SLOTS * engines + 40)))
        else:
            pmfs.append((count, compound_pmf(fractions, rows)))
    return pmfs


def port_refusals(fractions, engines, limit, model):
    """Expected port refusals per superframe over every half-iteration run."""
    if limit >= SLOTS * engines:
        return 0.0
    total = 0.0
    for half in range(max_halves(engines)):
        for count, pmf in step_pmfs(fractions[half], engines, model):
            total += BANKS * count * excess(pmf, limit)
    return total


def choose_push(fractions, engines, model):
    for limit in range(1, SLOTS * engines + 1):
        if port_refusals(fractions, engines, limit, model) < TARGET:
            return limit
    return SLOTS * engines


def decay_ratio(mean):
    """Tail ratio of a queue served once a slot with Poisson(mean) arrivals a slot.

    The queue length decays as z**-n, where z > 1 solves exp(mean (z - 1)) = z.
    """
    low, high = 1.0 + 1e-9, 2.0
    while math.exp(mean * (high - 1)) < high:
        high *= 2
    for _ in range(200):
        mid = (low + high) / 2
        if math.exp(mean * (mid - 1)) < mid:
            low = mid
        else:
            high = mid
    return 1 / low


def geometric_tail(hist, superframes, depth, analytic):
    """Offers per superframe at or above depth, extended geometrically from the tail.

    The tail is anchored at the last value that still has ANCHOR_COUNT offers at or
    above it, and extended with the larger of the fitted and the analytic ratio.
    """
    above = np.cumsum(hist[::-1])[::-1]
    anchors = np.nonzero(above >= ANCHOR_COUNT)[0]
    fit = np.nonzero(hist >= FIT_MIN_COUNT)[0][-FIT_BINS:]
    if len(anchors) == 0 or len(fit) < 2:
        return None
    anchor = int(anchors[-1])
    slope = np.polyfit(fit, np.log(hist[fit]), 1, w=np.sqrt(hist[fit]))[0]
    fitted = math.exp(slope)
    ratio = max(fitted, analytic)
    if ratio >= 1:
        return None

    def estimate(limit):
        if limit <= anchor:
            return above[limit] / superframes
        return above[anchor] / superframes * ratio ** (limit - anchor)

    needed = anchor
    while estimate(needed) >= TARGET:
        needed += 1
    return {"fitted": fitted, "anchor": anchor, "estimate": estimate(depth),
            "needed": needed, "at": estimate}


def recommend(port, xq_room, fq_room, push, xq_depth, fq_depth):
    """Write slots and depths whose refusals sum below the target.

    Starting from the given values, the term with the most refusals is raised by
    one until the sum is below the target.
    """
    sizes = [push, xq_depth, fq_depth]
    terms = (port, xq_room, fq_room)
    for _ in range(64):
        values = [term(size) for term, size in zip(terms, sizes)]
        if sum(values) < TARGET:
            return sizes, sum(values)
        sizes[values.index(max(values))] += 1
    return None, math.nan


# =============================================================================
# Report
# =============================================================================


def print_hist(title, hists, superframes):
    print(f"\n{title}, offers per superframe by value")
    top = max(int(np.nonzero(h)[0].max(initial=0)) for h in hists.values())
    print("value " + "".join(f"{'E=' + str(e):>11}" for e in hists))
    for value in range(top + 1):
        cells = "".join(f"{h[value] / superframes:11.3e}" if h[value] else f"{'':>11}"
                        for h in hists.values())
        print(f"{value:5d} {cells}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--superframes", type=int, default=2000)
    parser.add_argument("--ber", type=float, default=1e-3)
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--engines", default="2,3,4,5,6,7,8")
    add_size_options(parser)
    parser.add_argument("--analytic-push", action="store_true",
                        help="write slots from the Poisson tail of the streams instead")
    parser.add_argument("--fixed", action="store_true",
                        help="also run fixed reserves of 6 bank and 5 flip queue pushes, "
                             "with a flip queue push limit of 5")
    parser.add_argument("--cache", default="build/itr_sizing")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--hist", action="store_true")
    parser.add_argument("--draws", type=int, default=0,
                        help="first half-iterations drawn row by row from the cached "
                             "superframes, per engine count")
    parser.add_argument("--draws-only", action="store_true",
                        help="skip the runs of the decoded streams")
    parser.add_argument("--draw-seed", type=int, default=None,
                        help="seed of the drawn rows, the stream seed when not given")
    args = parser.parse_args()
    engine_list = [int(v) for v in args.engines.split(",")]
    sizes = sizes_from(args, engine_list)
    xq_depth, fq_depth, push, drain = sizes["xq"], sizes["fq"], sizes["push"], sizes["drain"]
    started = time.time()

    # Streams
    path = os.path.join(args.cache, f"stream_{args.ber:g}_{args.seed}.npz")
    corrections = load_streams(path, args.ber, args.seed, args.superframes, args.jobs)
    fractions = row_counts(corrections, args.superframes)
    print(f"{args.superframes} superframes at BER {args.ber:g}, seed {args.seed}, "
          f"{len(corrections)} corrections in {HALVES} half-iterations, "
          f"streams ready after {time.time() - started:.0f} s")
    for half in range(HALVES):
        mean = float(np.dot(np.arange(SLOTS + 1), fractions[half]))
        if mean:
            print(f"  half {half}: {mean:.4f} corrections per row read, rows with 1/2/3: "
                  + "/".join(f"{p:.4f}" for p in fractions[half][1:]))
    if args.analytic_push:
        push = {engines: choose_push(fractions, engines, "poisson") for engines in engine_list}
    print("\nSizes (DEC_ENGINES: XQ_PUSH_MAX/SX_XQ_DEPTH/SX_FQ_DEPTH/drain/OFFER_LEFT): "
          + ", ".join(f"{e}: {push[e]}/{xq_depth[e]}/{fq_depth[e]}/{drain[e]}/"
                      f"{offer_left(e, drain[e])}" for e in engine_list))
    status = 0
    if not args.draws_only:
        status = run_streams(args, engine_list, corrections, fractions, sizes)
    if args.draws:
        status = max(status, run_draws(args, engine_list, corrections, sizes))
    print(f"\nrun time {time.time() - started:.0f} s")
    return status


def run_streams(args, engine_list, corrections, fractions, sizes):
    xq_depth, fq_depth, push, drain = sizes["xq"], sizes["fq"], sizes["push"], sizes["drain"]

    # Runs
    tasks = []
    for engines in engine_list:
        tasks.append((args.superframes, engines, "requests", xq_depth[engines], push[engines],
                      fq_depth[engines], 0))
        if args.fixed:
            tasks.append((args.superframes, engines, "fixed", 16, 6, 15, 5))
    STREAMS["corrections"] = corrections
    with multiprocessing.get_context("fork").Pool(args.jobs) as pool:
        results = pool.map(simulate_task, tasks, chunksize=1)
    del STREAMS["corrections"]
    reserve = {task[1]: result for task, result in zip(tasks, results) if task[2] == "requests"}
    fixed = {task[1]: result for task, result in zip(tasks, results) if task[2] == "fixed"}

    # Per engine count
    print("\nReserve of the previous cycle's requests")
    for engines in engine_list:
        result = reserve[engines]
        line = (f"DEC_ENGINES {engines}: {result['corrections']} corrections, "
                f"XQ_PUSH_MAX {push[engines]}, refused {result['refused']} in "
                f"{result['superframes']} superframes")
        if engines in fixed:
            line += (f" (fixed reserves {fixed[engines]['refused']} in "
                     f"{fixed[engines]['superframes']} superframes)")
        print(line)
        print(f"  peak bank FIFO {result['peak'][0]} of {xq_depth[engines]}, peak flip queue "
              f"level {result['peak'][1]} of {fq_depth[engines]}, overflows "
              f"{result['overflow'][0]}/{result['overflow'][1]}")
        print("  failed checks: " + ", ".join(f"{name} {n}" for name, n in
                                               zip(CHECKS, result["failed"])))
        if engines in fixed:
            print("  fixed reserves, failed checks: " + ", ".join(
                f"{name} {n}" for name, n in zip(CHECKS, fixed[engines]["failed"])))
            print(f"  fixed reserves, peak bank FIFO {fixed[engines]['peak'][0]}, peak flip queue "
                  f"{fixed[engines]['peak'][1]}")
        halves = ", ".join(f"{h}: {n}" for h, n in enumerate(result["per_half"]) if n)
        if halves:
            print(f"  refused by half-iteration {halves}")
        for name, whole, later, depth in (
                ("bank FIFO", result["xq_hist"], result["xq_hist_later"], xq_depth[engines]),
                ("flip queue", result["fq_hist"], result["fq_hist_later"], fq_depth[engines])):
            whole_above = np.cumsum(whole[::-1])[::-1]
            later_above = np.cumsum(later[::-1])[::-1]
            top = int(np.nonzero(whole)[0].max(initial=0))
            print(f"  {name} positions at or above, all halves/later halves: " + ", ".join(
                f"{value}: {whole_above[value]}/{later_above[value]}"
                for value in range(max(0, top - 5), top + 1))
                + f", top of later halves {int(np.nonzero(later)[0].max(initial=0))}"
                + f" (refused at {depth})")

    # Requests per bank and read step against Poisson
    print("\nRequests to one bank in one read step of the first half-iteration, "
          "N >= n measured / Poisson / compound")
    for engines in engine_list:
        load = reserve[engines]["bank_load"]
        expect = {}
        for model in ("poisson", "compound"):
            tail = np.zeros(len(load))
            for count, pmf in step_pmfs(fractions[0], engines, model):
                cut = np.cumsum(pmf[::-1])[::-1][:len(load)]
                tail[:len(cut)] += BANKS * count * args.superframes * cut
            expect[model] = tail
        cells = []
        for n in range(3, len(load)):
            measured = int(load[n:].sum())
            if measured == 0 and n > 8:
                break
            cells.append(f"{n}: {measured}/{expect['poisson'][n]:.3g}/"
                         f"{expect['compound'][n]:.3g}")
        print(f"  E={engines}: " + ", ".join(cells))

    # Geometric tails
    print(f"\nExpected refusals per superframe (target below {TARGET:g}); room checks "
          "extended from the anchor value with the larger of the fitted and the analytic ratio")
    print("DEC_ENGINES  OFFER_LEFT  XQ_PUSH_MAX  port Poisson  port compound  analytic  "
          "XQ fit  XQ room  depth  FQ fit  FQ room  depth  total")
    advice = {}
    for engines in engine_list:
        result = reserve[engines]
        mean = engines * float(np.dot(np.arange(SLOTS + 1), fractions[0])) / BANKS
        analytic = decay_ratio(mean)
        port = port_refusals(fractions, engines, push[engines], "poisson")
        row = (f"{engines:11d} {offer_left(engines, drain[engines]):11d} {push[engines]:12d} "
               f"{port:13.1e} "
               f"{port_refusals(fractions, engines, push[engines], 'compound'):14.1e} "
               f"{analytic:9.3f}")
        total = port
        tails = []
        for hist, depth in ((result["xq_hist"], xq_depth[engines]),
                            (result["fq_hist"], fq_depth[engines])):
            tail = geometric_tail(hist, args.superframes, depth, analytic)
            tails.append(tail)
            if tail is None:
                row += f" {'n/a':>7} {'':>8} {'':>6}"
                total = math.nan
                continue
            row += f" {tail['fitted']:7.3f} {tail['estimate']:8.1e} {tail['needed']:6d}"
            total += tail["estimate"]
        print(row + f" {total:6.1e}")
        if None not in tails:
            found, total = recommend(
                lambda k, e=engines: port_refusals(fractions, e, k, "poisson"),
                tails[0]["at"], tails[1]["at"], push[engines], xq_depth[engines],
                fq_depth[engines])
            advice[engines] = (found, total)

    print(f"\nSmallest sizes with every refusal term summed below {TARGET:g} per superframe")
    print("DEC_ENGINES  XQ_PUSH_MAX  SX_XQ_DEPTH  SX_FQ_DEPTH  refusals  XQ depth allowed  "
          "FQ depth allowed")
    for engines, (found, total) in advice.items():
        if found is None:
            print(f"{engines:11d}  none found")
            continue
        left = offer_left(engines, drain[engines])
        print(f"{engines:11d} {found[0]:12d} {found[1]:12d} {found[2]:12d} {total:9.1e} "
              f"{left - XQ_LAND_LAT + 1:17d} {(left - FQ_LAND_LAT) // FLIP_CYCLES + 1:16d}")
    print("\nPort refusals per superframe by XQ_PUSH_MAX (Poisson / compound)")
    for engines in engine_list:
        print(f"  E={engines}: " + ", ".join(
            f"{k}: {port_refusals(fractions, engines, k, 'poisson'):.1e}/"
            f"{port_refusals(fractions, engines, k, 'compound'):.1e}"
            for k in range(4, min(13, SLOTS * engines + 1))))

    if args.hist:
        print_hist("Bank FIFO position C + pb + rb",
                   {e: reserve[e]["xq_hist"] for e in engine_list}, args.superframes)
        print_hist("Flip queue position L + pq + rq",
                   {e: reserve[e]["fq_hist"] for e in engine_list}, args.superframes)

    # A queue above its depth means the rule admitted more than the queue holds
    overflows = sum(int(result["overflow"].sum()) for result in reserve.values())
    if overflows:
        print(f"FAIL: {overflows} queue cycles above depth with the reserve of requests")
        return 1
    return 0


def draw_path(cache, engines, draws, seed, xq_depth, xq_push, fq_depth):
    name = f"draws_e{engines}_x{xq_depth}_p{xq_push}_f{fq_depth}_n{draws}_s{seed}.npz"
    return os.path.join(cache, name)


def run_draws(args, engine_list, corrections, sizes):
    xq_depth, fq_depth, push = sizes["xq"], sizes["fq"], sizes["push"]
    draw_seed = args.seed if args.draw_seed is None else args.draw_seed
    print(f"\n{args.draws} first half-iterations drawn row by row from the "
          f"{args.superframes} superframes, reserve of requests, offers at or above each "
          "value (count and per draw)")
    status = 0
    for engines in engine_list:
        begun = time.time()
        result = resample(corrections, args.superframes, engines, args.draws, draw_seed,
                          args.jobs, xq_depth[engines], push[engines], fq_depth[engines])
        print(f"DEC_ENGINES {engines}: XQ_PUSH_MAX {push[engines]}, SX_XQ_DEPTH "
              f"{xq_depth[engines]}, SX_FQ_DEPTH {fq_depth[engines]}, refused "
              f"{result['refused']} in {result['refused_superframes']} draws, peak bank "
              f"FIFO {result['peak'][0]}, peak flip queue level {result['peak'][1]}, "
              f"{time.time() - begun:.0f} s")
        print("  failed checks: " + ", ".join(f"{name} {n}" for name, n in
                                               zip(CHECKS, result["failed"])))
        for name, hist in (("bank FIFO position", result["xq_hist"]),
                           ("flip queue position", result["fq_hist"])):
            above = np.cumsum(hist[::-1])[::-1]
            top = int(np.nonzero(hist)[0].max(initial=0))
            print(f"  {name}: " + ", ".join(
                f"{value}: {above[value]} ({above[value] / args.draws:.1e})"
                for value in range(max(0, top - 9), top + 1)))
        np.savez(draw_path(args.cache, engines, args.draws, draw_seed, xq_depth[engines],
                           push[engines], fq_depth[engines]),
                 xq_hist=result["xq_hist"], fq_hist=result["fq_hist"],
                 xq_chunks=result["xq_chunks"], fq_chunks=result["fq_chunks"],
                 chunk=CHUNK,
                 failed=result["failed"], refused=result["refused"],
                 refused_superframes=result["refused_superframes"], draws=args.draws,
                 superframes=args.superframes, ber=args.ber, seed=args.seed)
        overflows = int(result["overflow"].sum())
        if overflows:
            print(f"FAIL: {overflows} queue cycles above depth in the drawn half-iterations")
            status = 1
    return status


if __name__ == "__main__":
    raise SystemExit(main())
