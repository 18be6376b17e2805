#!/usr/bin/env python3
# DDMTD tracker step model

import argparse
import math
import time

import numpy as np

T_PS = 2560.0
JITTER_PS = 5.0
PH_BITS = 48
PH_MASK = (1 << PH_BITS) - 1
AGE_W = 16
PIPE_Q = (AGE_W + 5 + 1) * 16
XING_Q = 40
FDET_LAG = 26
GRID = np.array([0.25, 0.3, 0.35, 0.4, 0.5, 0.6, 0.7, 0.8, 0.9, 1.0,
                 1.2, 1.4, 1.6, 1.8, 2.0])
U_BINS = 8
PRE_BEATS = 4
POST_BEATS = 90
STEP_MAX = 0.6
BINS = [0, 1, 2, 4, 8, 16, 32, POST_BEATS - 2]


def log(text):
    print(text, flush=True)


def ps(cycles):
    return cycles * T_PS


# Deglitcher

def deglitch(n_log2, win, onex, crossing, sigma_c, rng, chunk=512):
    """Run the deglitcher over one noisy rising beat edge per trial.

    Returns first + last (half helper cycles), last - first, and whether
    the deglitcher re-armed after the edge (a second edge in the same beat).
    Helper sample j sees the edge at j = crossing without noise.
    """
    slope = onex * 2.0 ** -n_log2 / (1 - 2.0 ** -n_log2)
    sigma_t = sigma_c / slope
    before = int(math.ceil(6.5 * sigma_t)) + 2
    after = int(math.ceil(6.5 * sigma_t)) + 2 * win + 2
    index = np.arange(-before, after + 1)
    trials = crossing.size
    tag2 = np.empty(trials, np.int64)
    spread = np.empty(trials, np.int64)
    rearm = np.zeros(trials, bool)
    for start in range(0, trials, chunk):
        stop = min(trials, start + chunk)
        offset = index[None, :] - crossing[start:stop, None]
        if sigma_t > 0:
            offset = offset + sigma_t * rng.standard_normal(offset.shape)
        level = offset >= 0

        # Find first high and the run of win highs that ends the edge
        first = np.argmax(level, axis=1)
        ones = np.cumsum(level, axis=1)
        padded = np.concatenate([np.zeros((stop - start, win), np.int64), ones], axis=1)
        full = (padded[:, win:] - padded[:, :-win]) == win
        done = np.argmax(full, axis=1)
        last = done - win + 1
        tag2[start:stop] = index[first] + index[last]
        spread[start:stop] = last - first

        # Check for a run of win lows after the edge, which re-arms it
        zeros = np.cumsum(~level, axis=1)
        zpad = np.concatenate([np.zeros((stop - start, win), np.int64), zeros], axis=1)
        zfull = (zpad[:, win:] - zpad[:, :-win]) == win
        cols = np.arange(index.size)[None, :]
        rearm[start:stop] = np.any(zfull & (cols - win + 1 > done[:, None]), axis=1)
    return tag2, spread, rearm


def tag_table(n_log2, win, sigma_c, per_bin, rng):
    tags = np.empty((GRID.size, U_BINS, per_bin), np.int64)
    spreads = np.empty_like(tags)
    rearms = 0
    for g, onex in enumerate(GRID):
        crossing = (np.repeat(np.arange(U_BINS), per_bin) + rng.random(U_BINS * per_bin)) / U_BINS
        tag2, spread, rearm = deglitch(n_log2, win, onex, crossing, sigma_c, rng)
        tags[g] = tag2.reshape(U_BINS, per_bin)
        spreads[g] = spread.reshape(U_BINS, per_bin)
        rearms += int(rearm.sum())
    return tags, spreads, rearms


# Frequency detector

def fdet_value(n_log2, period2):
    num = 2 * ((1 << n_log2) - 1) - period2
    mag = (np.abs(num) << (40 - n_log2)) // period2
    return np.where(num < 0, -mag, mag)


def phase_word(n_log2, tag2):
    p2 = np.mod(tag2, 2 * ((1 << n_log2) - 1))
    hi = p2 << (31 - n_log2)
    lo = p2 << (31 - 2 * n_log2) if 31 - 2 * n_log2 >= 0 else p2 >> (2 * n_log2 - 31)
    return (hi + lo) & 0xFFFFFFFF


def age_core16(n_log2, age):
    units = (age + 7) << 3
    return units + (units >> n_log2) + XING_Q + PIPE_Q


# Port with frequency steps

class Port:
    """Beat edges, samples and fdet values of a batch of ports.

    d is piecewise constant with steps at step_time (core cycles, sorted,
    inf when unused). Times are in core cycles of a helper locked to clk.
    """

    def __init__(self, n_log2, win, d0, beat0, step_time, step_dd, beats, rng, table=None):
        self.n = n_log2
        unit = 2.0 ** -n_log2
        cases = d0.size
        self.count = cases
        big = 1e15
        tau = np.concatenate([np.zeros((cases, 1)), np.where(np.isfinite(step_time), step_time, big)], axis=1)
        dseg = d0[:, None] + np.concatenate([np.zeros((cases, 1)), np.cumsum(step_dd, axis=1)], axis=1)
        self.tau = tau
        self.dseg = dseg
        self.beat0 = beat0

        # Integrate beat phase over the segments
        tend = np.concatenate([tau[:, 1:], np.full((cases, 1), 2 * big)], axis=1)
        brate = unit + dseg
        if np.any(brate <= 0):
            raise ValueError("port behind the helper")
        bstart = beat0[:, None] + np.concatenate(
            [np.zeros((cases, 1)), np.cumsum(brate[:, :-1] * (tau[:, 1:] - tau[:, :-1]), axis=1)], axis=1)
        self.bstart = bstart
        bend = bstart + brate * (tend - tau)

        # Solve each beat edge in its segment
        target = np.arange(1, beats + 1, dtype=float)[None, :, None]
        cand = tau[:, None, :] + (target - bstart[:, None, :]) / brate[:, None, :]
        inside = (bstart[:, None, :] <= target) & (target < bend[:, None, :])
        edge = np.where(inside, cand, 0.0).sum(axis=2)
        seg = np.argmax(inside, axis=2)
        self.edge = edge
        d_edge = np.take_along_axis(dseg, seg, axis=1)

        # Tag every edge with the deglitcher outcome
        helper = edge * (1 - unit)
        base = np.floor(helper)
        frac = helper - base
        if table is None:
            q = np.full(edge.shape, 2, np.int64)
            spread = np.zeros(edge.shape, np.int64)
        else:
            tags, spreads = table
            g = np.abs((1 + d_edge / unit)[..., None] - GRID).argmin(axis=-1)
            u = np.minimum((frac * U_BINS).astype(int), U_BINS - 1)
            pick = rng.integers(0, tags.shape[2], edge.shape)
            q = tags[g, u, pick]
            spread = spreads[g, u, pick]
        tag2 = 2 * base.astype(np.int64) + q
        self.smp48 = phase_word(n_log2, tag2) << 16

        # Age the word and place the residual on a core cycle
        age = spread + 2 * win + 12 + 2 * rng.integers(0, 4, edge.shape)
        a16 = age_core16(n_log2, age)
        self.a16 = a16
        shift = (tag2 / 2.0 - helper - 0.5) / (1 - unit)
        self.t_res = np.rint(edge + a16 / 16.0 + shift).astype(np.int64)
        self.t_fdet = self.t_res + FDET_LAG
        self.period2 = np.zeros(edge.shape, np.int64)
        self.period2[:, 1:] = np.diff(tag2, axis=1)
        self.period2[:, 0] = np.rint(2 * ((1 << n_log2) - 1) / (1 + d0 / unit))
        self.fdet = np.zeros(edge.shape, np.int64)
        self.fdet[:, 1:] = fdet_value(n_log2, self.period2[:, 1:])

    def phi(self, t):
        """True phase (clk minus RX), unwrapped, in cycles."""
        t = np.asarray(t, float)
        extra = t.ndim - 1
        tau = self.tau.reshape(self.tau.shape[:1] + (1,) * extra + self.tau.shape[1:])
        dseg = self.dseg.reshape(tau.shape)
        tend = np.concatenate([tau[..., 1:], np.full(tau.shape[:-1] + (1,), 3e15)], axis=-1)
        span = np.clip(t[..., None], tau, tend) - tau
        beat0 = self.beat0.reshape(self.beat0.shape + (1,) * extra)
        return -beat0 - (dseg * span).sum(axis=-1)

    def d_at(self, t):
        idx = (self.tau <= np.asarray(t)[:, None]).sum(axis=1) - 1
        return np.take_along_axis(self.dseg, idx[:, None], axis=1)[:, 0]


# Tracker

class Tracker:
    def __init__(self, n_log2, port, check):
        self.n = n_log2
        self.check = check
        cases = port.count
        t0 = np.zeros(cases, np.int64)
        self.t = t0
        self.ph = np.mod(np.rint(port.phi(t0.astype(float)) * 2.0 ** PH_BITS).astype(np.int64), 1 << PH_BITS)
        self.rate = -np.rint(port.dseg[:, 0] * 2.0 ** PH_BITS).astype(np.int64)
        self.acq = np.zeros(cases, bool)
        self.seeded = np.ones(cases, bool)
        self.good = np.full(cases, 2, np.int8)
        self.seed = self.rate.copy()
        self.band = np.ones(cases, bool)
        self.check_hits = np.zeros(cases, np.int64)
        self.residual_hits = np.zeros(cases, np.int64)
        self.jump_hits = np.zeros(cases, np.int64)
        self.gap_hits = np.zeros(cases, np.int64)
        self.far_prev = np.zeros(cases, bool)
        self.side_prev = np.zeros(cases, bool)

    def ok(self):
        return (self.good == 2) & self.band

    def gap(self, lost):
        self.acq = self.acq | lost
        self.good = np.where(lost, 0, self.good).astype(np.int8)
        self.seeded = self.seeded & ~lost
        self.gap_hits += lost

    def advance(self, t):
        return (self.ph + self.rate * (t - self.t)) & PH_MASK

    def sample(self, c, smp48, a16):
        n = self.n
        ph_c = self.advance(c)
        res = (smp48 + ((self.rate * a16) >> 4) - ph_c) & PH_MASK
        res = np.where(res >= 1 << (PH_BITS - 1), res - (1 << PH_BITS), res)
        small = (res >= -(1 << (PH_BITS - 3))) & (res < 1 << (PH_BITS - 3))

        # Set outright, correct, or drop to acquisition
        acq = self.acq
        fix = ~acq & small
        far = ~acq & ~small
        self.residual_hits += far & (self.good == 2)
        delta = np.where(acq, res, np.where(fix, res >> 2, 0))
        self.ph = (ph_c + 2 * self.rate + delta) & PH_MASK
        self.rate = np.where(fix, self.rate + (res >> (n + 4)), np.where(far, self.seed, self.rate))
        self.good = np.where(fix, np.minimum(self.good + 1, 2), 0).astype(np.int8)
        self.acq = np.where(acq, ~self.seeded, far)
        self.seeded = np.where(far, True, self.seeded)
        self.t = c + 2
        return res

    def fdet(self, f, value, valid):
        n = self.n
        ph_f = self.advance(f)
        new = -(value << 8)
        gap = (value << 8) + self.rate
        off = (gap >= 1 << (43 - n)) | (gap < -(1 << (43 - n)))
        jump_far = (gap >= 1 << (42 - n)) | (gap < -(1 << (42 - n)))
        tracked = self.good == 2

        # Seed again on two far values in a row on the same side
        side = gap < 0
        again = off & self.far_prev & (side == self.side_prev)
        self.far_prev = np.where(valid, off, self.far_prev)
        self.side_prev = np.where(valid, side, self.side_prev)
        take = valid & (~tracked | (again if self.check else False))
        jump = valid & ~tracked & self.seeded & jump_far
        restart = take & (~self.seeded | tracked)
        self.check_hits += take & tracked
        self.jump_hits += jump

        self.ph = np.where(valid, (ph_f + self.rate) & PH_MASK, self.ph)
        self.t = np.where(valid, f + 1, self.t)
        self.rate = np.where(take, new, self.rate)
        self.seeded = self.seeded | take
        drop = restart | jump
        self.acq = self.acq | drop
        self.good = np.where(drop, 0, self.good).astype(np.int8)
        self.seed = np.where(valid, new, self.seed)
        self.band = np.where(valid, (value > -(3 << (38 - n))) & (value < 1 << (40 - n)), self.band)
        return gap


def run(port, tracker):
    """Step the tracker beat by beat and keep the error of every segment."""
    cases, beats = port.edge.shape
    segs = 3 * beats
    t0 = np.zeros((cases, segs))
    t1 = np.zeros((cases, segs))
    e0 = np.zeros((cases, segs))
    slope = np.zeros((cases, segs))
    peak = np.zeros((cases, segs))
    ok = np.zeros((cases, segs), bool)
    gaps = np.zeros((cases, beats))
    steps = port.tau[:, 1:]
    rows = np.arange(cases)

    def segment(index, t_end):
        start = tracker.t.astype(float)
        end = t_end.astype(float)
        phi0 = port.phi(start)
        est = tracker.ph / 2.0 ** PH_BITS
        err = est - phi0
        err -= np.rint(err)
        rate = tracker.rate / 2.0 ** PH_BITS
        worst = np.maximum(np.abs(err), np.abs(err + rate * (end - start) - (port.phi(end) - phi0)))
        for s in range(steps.shape[1]):
            ts = steps[:, s]
            inside = (ts > start) & (ts < end)
            if inside.any():
                tsv = np.where(inside, ts, start)
                at = np.abs(err + rate * (tsv - start) - (port.phi(tsv) - phi0))
                worst = np.where(inside, np.maximum(worst, at), worst)
        t0[rows, index] = start
        t1[rows, index] = end
        e0[rows, index] = err
        slope[rows, index] = rate + port.d_at(end)
        peak[rows, index] = np.minimum(worst, 0.5)
        ok[rows, index] = tracker.ok()

    # Supervise the gap from each word to the next, in core cycles
    valid = port.t_res - 23
    over = valid[:, :-1] + port.period2[:, :-1] + 1
    lost_at = np.concatenate([np.where(valid[:, 1:] > over, over, -1), np.full((cases, 1), -1)], axis=1)

    for k in range(beats):
        segment(3 * k, port.t_res[:, k])
        tracker.sample(port.t_res[:, k], port.smp48[:, k], port.a16[:, k])
        segment(3 * k + 1, port.t_fdet[:, k])
        gaps[:, k] = tracker.fdet(port.t_fdet[:, k], port.fdet[:, k], np.full(cases, k > 0))
        lost = lost_at[:, k] > 0
        segment(3 * k + 2, np.where(lost, np.maximum(lost_at[:, k], tracker.t), tracker.t))
        tracker.gap(lost)
    return dict(t0=t0, t1=t1, e0=e0, slope=slope, peak=peak, ok=ok, gap=gaps,
                rate=tracker.rate, ok_end=tracker.ok(), check_hits=tracker.check_hits,
                residual_hits=tracker.residual_hits, jump_hits=tracker.jump_hits,
                gap_hits=tracker.gap_hits)


# Figures of a batch

def figures(n_log2, port, seg, t_last, t_first):
    unit = 2.0 ** -n_log2
    d_end = port.dseg[:, -1]
    beat = 1.0 / (unit + d_end)
    t0, t1, e0, g, peak, ok = seg["t0"], seg["t1"], seg["e0"], seg["slope"], seg["peak"], seg["ok"]
    tl = t_last[:, None]
    after = t1 > tl
    linear = t0 >= tl

    # Worst error in bins of time after the last step
    e_1 = np.abs(e0 + g * (t1 - t0))
    profile = np.zeros((port.count, len(BINS) - 1))
    for b in range(len(BINS) - 1):
        lo = tl + BINS[b] * beat[:, None]
        hi = tl + BINS[b + 1] * beat[:, None]
        a = np.maximum(t0, lo)
        z = np.minimum(t1, hi)
        part = np.maximum(np.abs(e0 + g * (a - t0)), np.abs(e0 + g * (z - t0)))
        part = np.where(linear, np.minimum(part, 0.5), peak)
        profile[:, b] = np.where(ok & (z > a), part, 0).max(axis=1)
    late = tl + 2 * beat[:, None]
    late_peak = np.minimum(np.maximum(np.abs(e0 + g * (np.maximum(t0, late) - t0)), e_1), 0.5)
    worst_late = np.where(ok & (t1 > late), late_peak, 0).max(axis=1)
    worst_any = np.where(ok & after, peak, 0).max(axis=1)

    # Last time above each bound
    settle = {}
    for name, bound_ps in (("200", 200.0), ("50", 50.0)):
        bound = bound_ps / T_PS
        over = ok & after & (peak > bound)
        e_end = e0 + g * (t1 - t0)
        wrap_end = np.abs(e_end - np.rint(e_end))
        with np.errstate(divide="ignore", invalid="ignore"):
            cross = np.where(e0 > bound, t0 + (bound - e0) / g, t0 + (-bound - e0) / g)
        cross = np.where(np.isfinite(cross), np.clip(cross, t0, t1), t1)
        last = np.where(linear & (wrap_end <= bound) & (np.abs(e_end) <= bound), cross, t1)
        last = np.where(over, last, -np.inf).max(axis=1)
        settle[name] = np.where(np.isfinite(last), np.maximum(last - t_last, 0) / beat, 0.0)

    # Rate alias with ph_ok set well after the step
    settled = ok & (t0 > tl + 4 * beat[:, None])
    rate_err = np.where(settled, np.abs(g) / unit, 0).max(axis=1)
    alias = rate_err >= 0.125

    # Drop and return of ph_ok after the first step
    tf = t_first[:, None]
    rows = np.arange(port.count)
    was_ok = ok[rows, np.maximum((t1 <= tf).sum(axis=1) - 1, 0)]
    drop_mask = ~ok & (t0 >= tf)
    has_drop = drop_mask.any(axis=1)
    drop_idx = np.argmax(drop_mask, axis=1)
    t_drop = t0[rows, drop_idx]
    back_mask = ok & (np.arange(ok.shape[1])[None, :] > drop_idx[:, None])
    has_back = back_mask.any(axis=1) & has_drop
    t_back = t0[rows, np.argmax(back_mask, axis=1)]
    return dict(worst_late=worst_late, worst_any=worst_any, settle200=settle["200"],
                settle50=settle["50"], alias=alias, rate_err=rate_err, was_ok=was_ok,
                has_drop=has_drop, drop=(t_drop - t_first) / beat,
                has_back=has_back, back=(t_back - t_first) / beat,
                ok_end=seg["ok_end"], beat=beat, profile=profile, onex_end=1 + d_end / unit, check_hits=seg["check_hits"],
                residual_hits=seg["residual_hits"], jump_hits=seg["jump_hits"],
                gap_hits=seg["gap_hits"])


def simulate(n_log2, win, cases, rng, table, check=True, chunk=4000):
    d0, beat0, step_time, step_dd = cases
    beats = PRE_BEATS + 1 + POST_BEATS
    parts = []
    for start in range(0, d0.size, chunk):
        stop = min(d0.size, start + chunk)
        port = Port(n_log2, win, d0[start:stop], beat0[start:stop], step_time[start:stop],
                    step_dd[start:stop], beats, rng, table)
        seg = run(port, Tracker(n_log2, port, check))
        st = step_time[start:stop]
        t_last = np.where(np.isfinite(st), st, -np.inf).max(axis=1)
        parts.append(figures(n_log2, port, seg, t_last, st[:, 0]))
    return {key: np.concatenate([p[key] for p in parts]) for key in parts[0]}


# Step cases

def in_band(onex):
    return (onex > 0.25) & (onex < 2.0)


def single_cases(n_log2, onex_after, dd, places, rng):
    """One step of dd (units of 2^-N) per case, at every place of places.

    A place is (fraction of the beat, cycles) after the beat edge of index
    PRE_BEATS, counted with the initial d.
    """
    unit = 2.0 ** -n_log2
    onex_before = onex_after - dd
    keep = in_band(onex_before) & in_band(onex_after)
    onex_before, dd = onex_before[keep], dd[keep]
    count = len(places)
    d0 = np.repeat((onex_before - 1) * unit, count)
    step = np.repeat(dd * unit, count)
    frac = np.tile([p[0] for p in places], onex_before.size)
    cycles = np.tile([p[1] for p in places], onex_before.size)
    beat0 = rng.random(d0.size)
    beat = 1.0 / (unit + d0)
    edge = (PRE_BEATS + 1 - beat0) * beat
    return d0, beat0, (edge + frac * beat + cycles)[:, None], step[:, None]


def multi_cases(n_log2, count, rng, spread=1.0, most=3):
    """Two or more steps inside spread beats, every d on the way in range."""
    unit = 2.0 ** -n_log2
    d0 = np.empty(count)
    times = np.full((count, most), np.inf)
    steps = np.zeros((count, most))
    filled = 0
    while filled < count:
        onex = rng.uniform(0.26, 1.99)
        many = rng.integers(2, most + 1)
        dd = rng.uniform(-STEP_MAX, STEP_MAX, many)
        if not np.all(in_band(onex + np.cumsum(dd))):
            continue
        d0[filled] = (onex - 1) * unit
        steps[filled, :many] = dd * unit
        times[filled, :many] = np.sort(rng.random(many)) * spread / (onex * unit)
        filled += 1
    beat0 = rng.random(count)
    edge = (PRE_BEATS + 1 - beat0) / (unit + d0)
    return d0, beat0, times + edge[:, None], steps


def join(*sets):
    width = max(s[2].shape[1] for s in sets)

    def pad(a, fill):
        return np.concatenate([a, np.full((a.shape[0], width - a.shape[1]), fill)], axis=1)
    return (np.concatenate([s[0] for s in sets]), np.concatenate([s[1] for s in sets]),
            np.concatenate([pad(s[2], np.inf) for s in sets]),
            np.concatenate([pad(s[3], 0.0) for s in sets]))


def places(win, n_log2):
    sample = win * (1 + 2.0 ** -n_log2) + 36
    return ([(f, 0.0) for f in np.linspace(0, 1, 12, endpoint=False)]
            + [(0.0, c) for c in (200.0, 700.0, 1500.0, sample - 6, sample + 12, sample + 40)])


# Steady port noise

def fdet_noise(n_log2, win, onex, pairs, sigma_c, rng):
    unit = 2.0 ** -n_log2
    beat_h = ((1 << n_log2) - 1) / onex
    first = rng.random(pairs)
    second = first + beat_h
    base = np.floor(second)
    tag_a, _, rearm_a = deglitch(n_log2, win, onex, first, sigma_c, rng)
    tag_b, _, rearm_b = deglitch(n_log2, win, onex, second - base, sigma_c, rng)
    period2 = 2 * base.astype(np.int64) + tag_b - tag_a
    err = (fdet_value(n_log2, period2) / 2.0 ** 40 - (onex - 1) * unit) / unit
    return err, int(rearm_a.sum() + rearm_b.sum())


def steady_gap(n_log2, win, table, replicas, beats, rng):
    unit = 2.0 ** -n_log2
    onex = np.repeat(GRID[1:-1], replicas)
    cases = onex.size
    port = Port(n_log2, win, (onex - 1) * unit, rng.random(cases), np.full((cases, 1), np.inf),
                np.zeros((cases, 1)), beats, rng, table)
    seg = run(port, Tracker(n_log2, port, True))
    gap = seg["gap"][:, 20:] / 2.0 ** PH_BITS / unit
    lost = (~seg["ok"][:, 40:]).any(axis=1)
    error = seg["e0"][:, 80:]
    rms = np.sqrt((error ** 2).mean(axis=1))
    return onex, gap, lost, rms, seg["check_hits"]


def tail(mean, sigma, bound):
    return 0.5 * (math.erfc((bound - mean) / (sigma * math.sqrt(2)))
                  + math.erfc((bound + mean) / (sigma * math.sqrt(2))))


# Report

def row(label, value):
    log("  %-58s %s" % (label, value))


def model_n(n_log2, args, rng):
    unit = 2.0 ** -n_log2
    win = 1 << (n_log2 - 6)
    sigma_c = args.jitter / T_PS
    threshold = 1 / 32.0
    scale = 1 if not args.quick else 3
    started = time.process_time()
    log("N = %d: DGL_WIN %d, 2^-N = %.3f ppm, threshold 2^-(N+5) = %.3f ppm, %.1f ps rms jitter"
        % (n_log2, win, unit * 1e6, unit * threshold * 1e6, args.jitter))

    # Tabulate deglitched tags
    log("  deglitcher tags ...")
    tags, spreads, rearms = tag_table(n_log2, win, sigma_c, 256 // scale, rng)
    table = (tags, spreads) if args.jitter > 0 else None

    # Sweep single and multiple steps with the fdet check
    onex_after = np.linspace(0.27, 1.98, 36 // scale)
    grid_dd = np.linspace(-STEP_MAX, STEP_MAX, 25 // scale)
    oa, dd = np.meshgrid(onex_after, grid_dd, indexing="ij")
    alias_oa, alias_dd = [], []
    for k in (1, 2):
        for sign in (1, -1):
            for e in (-0.02, -0.005, 0.0, 0.005, 0.02):
                alias_oa.append(onex_after)
                alias_dd.append(sign * k * onex_after * (1 + e))
    alias_oa = np.concatenate(alias_oa)
    alias_dd = np.concatenate(alias_dd)
    fit = np.abs(alias_dd) <= STEP_MAX
    spots = places(win, n_log2)
    single = single_cases(n_log2, np.concatenate([oa.ravel(), alias_oa[fit]]),
                          np.concatenate([dd.ravel(), alias_dd[fit]]), spots, rng)
    multi = multi_cases(n_log2, 3000 // scale, rng)
    cases = join(single, multi)
    log("  %d step cases (%d single, %d with two or three steps) ..."
        % (cases[0].size, single[0].size, multi[0].size))
    big = simulate(n_log2, win, cases, rng, table, check=True)
    ok_before = big["was_ok"]

    # Spread up to four steps over four beats
    log("  steps over several beats ...")
    spread = simulate(n_log2, win, multi_cases(n_log2, 2000 // scale, rng, spread=4.0, most=4),
                      rng, table, check=True)

    # Repeat the single steps without the fdet check
    log("  same single steps without the fdet check ...")
    old = simulate(n_log2, win, single, rng, table, check=False)

    # Sweep small steps
    small_dd = np.concatenate([s * np.array([0.25, 0.5, 0.75, 0.95]) * threshold for s in (1, -1)])
    oa2, dd2 = np.meshgrid(np.linspace(0.27, 1.98, 24 // scale), small_dd, indexing="ij")
    small = simulate(n_log2, win, single_cases(n_log2, oa2.ravel(), dd2.ravel(), spots, rng),
                     rng, table, check=True)
    log("  %d small step cases ..." % small["beat"].size)

    # Time ph_ok drop and return against step size
    sizes = np.array([1.0, 1.25, 2.0, 4.0, 8.0, 19.2]) * threshold
    drop_rows = []
    for size in sizes:
        oa3, dd3 = np.meshgrid(np.linspace(0.27, 1.98, 24 // scale), np.array([size, -size]), indexing="ij")
        res = simulate(n_log2, win, single_cases(n_log2, oa3.ravel(), dd3.ravel(), spots, rng),
                       rng, table, check=True)
        drop_rows.append((size, res))
    log("  drop and return cases done ...")

    # Measure fdet noise and the steady gap
    worst_err, worst_sigma, mc_rearm = 0.0, 0.0, 0
    for onex in GRID[1:-1]:
        err, rearm = fdet_noise(n_log2, win, onex, 4096 // scale, sigma_c, rng)
        worst_err = max(worst_err, float(np.abs(err).max()))
        worst_sigma = max(worst_sigma, float(err.std()))
        mc_rearm += rearm
    onex_s, gap, lost, rms, steady_hits = steady_gap(n_log2, win, table, 4 if not args.quick else 1, 600 // scale, rng)
    gap_sigma = gap.std(axis=1)
    gap_mean = gap.mean(axis=1)
    worst_p, worst_at, worst_time = 0.0, onex_s[0], math.inf
    for i in range(onex_s.size):
        p = tail(gap_mean[i], gap_sigma[i], threshold)
        mean_time = 1.0 / (onex_s[i] * unit) * T_PS * 1e-12 / max(p, 1e-300)
        if p > worst_p:
            worst_p, worst_at, worst_time = p, onex_s[i], mean_time

    # Print the table
    log("")
    log("N = %d model figures (T = 2.56 ns, DGL_WIN = %d, beats B after the last step)" % (n_log2, win))
    row("step cases with ph_ok set before the step", "%d of %d%s" % (ok_before.sum(), ok_before.size, "".join(
        " (1 + d x 2^N = %.3f)" % v for v in (big["onex_end"] - cases[3].sum(axis=1) / unit)[~ok_before][:4])))
    row("with the fdet check: ph_ok set on a whole-cycle rate alias", "%d cases" % big["alias"].sum())
    row("with the fdet check: worst rate error, ph_ok set, > 4 B", "%.4f x 2^-N" % big["rate_err"].max())
    row("with the fdet check: worst error, ph_ok set, any time", "%.0f ps" % ps(big["worst_any"].max()))
    prof = big["profile"].max(axis=0)
    row("with the fdet check: worst error, ph_ok set, by time after step",
        " ".join("%g-%gB:%.0f" % (BINS[b], BINS[b + 1], ps(prof[b])) for b in range(prof.size)))
    hit = big["check_hits"] > 0
    res_first = (big["residual_hits"] > 0) & ~hit
    row("with the fdet check: dropped by the fdet check / by a residual only", "%d / %d cases" % (hit.sum(), res_first.sum()))
    row("with the fdet check: ph_ok dropped by the gap supervision", "%d cases" % (big["gap_hits"] > 0).sum())
    row("with the fdet check: phase set again by a far seed (seed jump)", "%d cases" % (big["jump_hits"] > 0).sum())
    keep = ~big["has_drop"]
    if keep.any():
        row("with the fdet check: worst error > 2 B where ph_ok never dropped", "%.0f ps in %d cases"
            % (ps(big["worst_late"][keep].max()), keep.sum()))
    row("with the fdet check: worst error, ph_ok set, > 2 B", "%.0f ps" % ps(big["worst_late"].max()))
    row("with the fdet check: stays within 200 ps after", "%.1f B" % big["settle200"].max())
    row("with the fdet check: stays within 50 ps after", "%.1f B" % big["settle50"].max())
    clear = ~big["ok_end"]
    row("with the fdet check: ph_ok clear at the end of the run", "%d cases%s" % (clear.sum(), "".join(
        " (1 + d x 2^N = %.3f)" % v for v in big["onex_end"][clear][:4])))
    row("steps spread over four beats: alias cases, worst > 2 B", "%d of %d, %.0f ps"
        % (spread["alias"].sum(), spread["alias"].size, ps(spread["worst_late"].max())))
    row("steps spread over four beats: within 200 ps / 50 ps after", "%.1f B / %.1f B"
        % (spread["settle200"].max(), spread["settle50"].max()))
    row("without the fdet check: ph_ok set on a whole-cycle rate alias", "%d of %d single steps"
        % (old["alias"].sum(), old["alias"].size))
    row("without the fdet check: worst error, ph_ok set, > 2 B", "%.0f ps" % ps(old["worst_late"].max()))
    row("small steps: ph_ok dropped (by the fdet check, by a residual)", "%d of %d (%d, %d)"
        % (small["has_drop"].sum(), small["has_drop"].size, (small["check_hits"] > 0).sum(),
           ((small["residual_hits"] > 0) & (small["check_hits"] == 0)).sum()))
    prof = small["profile"].max(axis=0)
    row("small steps: worst error, ph_ok set, by time after step",
        " ".join("%g-%gB:%.0f" % (BINS[b], BINS[b + 1], ps(prof[b])) for b in range(prof.size)))
    row("small steps: worst error, ph_ok set", "%.0f ps" % ps(small["worst_any"].max()))
    row("small steps: stays within 200 ps / 50 ps after", "%.1f B / %.1f B"
        % (small["settle200"].max(), small["settle50"].max()))
    for size, res in drop_rows:
        drops = res["has_drop"]
        backs = res["has_back"]
        text = "%d of %d drop" % (drops.sum(), drops.size)
        if drops.any():
            text += ", drop %.1f-%.1f B" % (res["drop"][drops].min(), res["drop"][drops].max())
        if backs.any():
            text += ", back %.1f-%.1f B" % (res["back"][backs].min(), res["back"][backs].max())
        if backs.any():
            text += ", span %.1f-%.1f B" % ((res["back"] - res["drop"])[backs].min(),
                                             (res["back"] - res["drop"])[backs].max())
        if (drops & ~backs).any():
            text += ", %d not back" % (drops & ~backs).sum()
        row("step %.2f x 2^-(N+5): ph_ok" % (size / threshold), text)
    row("fdet error (deglitcher Monte Carlo), worst sigma / max", "%.4f / %.4f x 2^-N"
        % (worst_sigma, worst_err))
    row("steady |rate + fdet|, worst sigma / max seen", "%.4f / %.4f x 2^-N"
        % (gap_sigma.max(), np.abs(gap).max()))
    row("threshold over worst steady sigma", "%.1f" % (threshold / gap_sigma.max()))
    row("far value per beat (Gaussian tail), worst d", "%.1e at 1 + d x 2^N = %.2f"
        % (worst_p, worst_at))
    row("mean time between far values at that d", "%.1e s" % worst_time)
    row("steady ports that lost ph_ok, re-seeds by the fdet check", "%d of %d, %d" % (lost.sum(), lost.size, steady_hits.sum()))
    row("steady tracked phase error rms, range over d", "%.1f-%.1f ps" % (ps(rms.min()), ps(rms.max())))
    row("deglitcher re-armed within an edge (table, noise pairs)", "%d, %d" % (rearms, mc_rearm))
    log("  (%.0f s of CPU for N = %d)" % (time.process_time() - started, n_log2))
    log("")
    return big, old


def bug_case(args, rng):
    n_log2 = 16
    unit = 2.0 ** -n_log2
    win = 1 << (n_log2 - 6)
    sigma_c = args.jitter / T_PS
    tags, spreads, _ = tag_table(n_log2, win, sigma_c, 64, rng)
    table = (tags, spreads) if args.jitter > 0 else None
    d_before, d_after = -0.977e-6, -8.106e-6
    offsets = np.linspace(200, 1500, 14)
    count = offsets.size
    beat0 = rng.random(count)
    d0 = np.full(count, d_before)
    edge = (PRE_BEATS + 1 - beat0) / (unit + d0)
    cases = (d0, beat0, (edge + offsets)[:, None], np.full((count, 1), d_after - d_before))
    log("Core clock step of 7.129 ppm at N = 16, d -0.977 to -8.106 ppm, 200-1500 cycles after a beat edge")
    beat = 1.0 / (unit + d_after)
    for check in (False, True):
        res = simulate(n_log2, win, cases, rng, table, check=check)
        name = "with" if check else "without"
        row("%s fdet check: ph_ok set on a whole-cycle rate alias" % name, "%d of %d"
            % (res["alias"].sum(), count))
        row("%s fdet check: ph_ok dropped by the gap supervision" % name, "%d of %d"
            % ((res["gap_hits"] > 0).sum(), count))
        row("%s fdet check: rate error, ph_ok set, > 4 B" % name,
            "%.3f-%.3f cycles per beat" % ((res["rate_err"] * unit * beat).min(),
                                            (res["rate_err"] * unit * beat).max()))
        row("%s fdet check: worst error, ph_ok set, > 2 B" % name,
            "%.0f ps" % ps(res["worst_late"].max()))
    log("")


def main():
    parser = argparse.ArgumentParser(description="DDMTD tracker step model")
    parser.add_argument("--n", type=int, nargs="*", default=[10, 14, 16])
    parser.add_argument("--jitter", type=float, default=JITTER_PS, help="RX edge jitter, ps rms")
    parser.add_argument("--seed", type=int, default=1588)
    parser.add_argument("--quick", action="store_true", help="coarse grids for a smoke run")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    started = time.time()
    log("Model of the DDMTD tracker, not an RTL simulation")
    log("")
    bug_case(args, rng)
    for n_log2 in args.n:
        model_n(n_log2, args, rng)
    log("Done in %.0f s (%.0f s of CPU)" % (time.time() - started, time.process_time()))


if __name__ == "__main__":
    main()
