#!/usr/bin/env python3
"""Generate the coefficient profiles and loop settings of the CPM demodulator."""

import argparse
import itertools
import math
import os
import sys

import numpy as np
from scipy.special import erfc

OVERSAMPLE = 64
TAPS = 20
AMPLITUDE = 8192.0
SPS_LIST = (4, 6, 8)

MODES = {
    "gmsk": dict(shape="gauss", length=4, bt=0.25, h=0.5, m=2,
                 detect=(0, 1), ted=(0, 1), ped=(0, 1), fdd=0, monitor=0),
    # without pulse 3 the noncoherent 2RC decisions fail from a residual of 0.003 cycles per symbol
    "2rc_h14": dict(shape="rc", length=2, h=0.25, m=4,
                    detect=(0, 1, 2), detect_nc=(0, 1, 2, 3), ted=(0,), ted_nc=(0, 1, 2), ped=(0,), fdd=0,
                    monitor=0),
    "3rc_h12": dict(shape="rc", length=3, h=0.5, m=4,
                    detect=(0, 1, 2, 3), ted=(0, 1), ped=(0, 1), fdd=0, monitor=1),
}

LOOP_BANDWIDTHS = dict(timing=(1e-3, 5e-3), phase=(1e-2, 5e-2), freq=(1e-3, 5e-3))

# Normalized bandwidths B T_s (acquisition, tracking), window length and lock
# levels of each mode and build, tuned in the double-precision model on seeds
# 9000 to 9999. The frequency acquisition bandwidth is 5e-3 except in 3RC and
# noncoherent 2RC.
# freq_level and phase_level are the least mean c_ref and c_phase per symbol,
# None waives the condition. timing_limit is the largest mean timing error in
# symbols, false_level the least mean |e_mon| per symbol of a false lock.
# false_band, where given, replaces it with the mean e_mon per symbol at or
# above which and at or below which a window shows false lock, None for no
# limit on that side.
# reseed_windows, where given, is the run of false-lock windows that re-seeds
# from tracking, otherwise 1. refine_windows is the number of judged windows
# in states 3 and 1 after which a channel is re-seeded back to state 0.
# floor_level, where given, is the c_ref per symbol at or below which a window
# in states 3 and 1 is below the floor, and floor_windows the run of such windows that
# re-seeds, otherwise the floor is off. loss_windows, where given, is the run
# of bad windows that ends tracking, otherwise 1.
# schedule, where given, is the frequency gain schedule (steps, step_shift,
# length_shift, step_length), otherwise none.
# phase2, where given, replaces phase for the second-order gains. jump, where
# given, is the re-seed jump in symbols, otherwise it is one input sample.
# The phase loop oscillates above about 5e-2 because of its delay of about
# seven symbols. The noncoherent frequency tracking bandwidth is that of the
# FDD in state 3. The same gain drives vq in states 1 and 2, where the ratio
# of the slopes makes the loop about nine times wider for GMSK.
TUNING = {
    "gmsk": dict(
        coherent=dict(timing=(1.4e-2, 1e-3), freq=(5e-3, 5e-4), phase=(3e-2, 1e-2), window=256,
                      freq_level=350, phase_level=2500, timing_limit=0.1, false_level=None, refine_windows=15),
        noncoherent=dict(timing=(5e-3, 1e-3), freq=(5e-3, 5e-4), window=256,
                         freq_level=50, timing_limit=0.1, false_level=None, refine_windows=15)),
    "2rc_h14": dict(
        coherent=dict(timing=(1.4e-2, 1e-3), freq=(5e-3, 2e-4), phase=(3e-2, 1e-2), window=256,
                      freq_level=75, phase_level=1200, timing_limit=0.1, false_level=None, schedule=(1, 3, 0, 300),
                      refine_windows=15, loss_windows=2),
        # The noncoherent TED has a second stable zero near -0.37 symbol. With pulses 0 to 2
        # in the TED that zero sits where the monitor on pulse 0 is not zero, so the monitor
        # sees it, and a half-symbol jump lands in the pull-in range of the true zero.
        # The tight timing limit keeps the window after a jump, where the TED and the
        # monitor agree, from re-seeding again. The FDD of 2RC jitters by 0.036 cycles per
        # symbol at 5e-3, far beyond the 0.01 that vq can pull in from, so both frequency
        # bandwidths are lower and the window is longer than for GMSK.
        noncoherent=dict(timing=(1e-2, 1e-3), freq=(1e-3, 2e-4), window=1792,
                         freq_level=100, timing_limit=0.0043, false_band=(40, -28), reseed_windows=3, jump=0.5,
                         refine_windows=15)),
    # A timing false lock of 3RC waits in state 3 at a c_ref of -90 to -125 per symbol,
    # below noise and a slipping carrier, so one window at or below -90 re-seeds it.
    # A coherent 2RC channel in tracking has rare windows with a low c_ref, so its loss
    # needs two. The noncoherent 2RC loss stays at one window, because a slipping carrier
    # there leaves every other window good and a run of two can miss it.
    # The false-lock monitor of 3RC needs pulse 1 and a long window. The 3RC FDD
    # jitters by 0.09 cycles per symbol at 5e-3 from its own pattern noise, far
    # beyond the pull-in of the phase loop, so it runs at 2e-5 in every state and
    # the phase loop does the acquisition. The false-lock levels stay above the
    # monitor sum of a locked channel whose TED uses pulses 0 to 2, which leaves
    # the coherent timing false lock to c_phase.
    "3rc_h12": dict(
        coherent=dict(timing=(2e-2, 1e-3), freq=(2e-5, 2e-5), phase=(4e-2, 1e-2), phase2=(2e-2, 1e-2),
                      window=4096,
                      freq_level=8, phase_level=9500, timing_limit=0.1, false_level=80, refine_windows=15,
                      floor_level=-90, floor_windows=1),
        noncoherent=dict(timing=(5e-3, 1e-3), freq=(2e-5, 2e-5), window=4096,
                         freq_level=2, timing_limit=0.1, false_band=(45, -60), reseed_windows=3,
                         refine_windows=15, floor_level=-90, floor_windows=1)),
}

# Weight of the quadrature parts of c_ref and c_phase, 3 fraction bits. For
# h = 1/4 it is 2.0 rather than cot(pi/8) = 2.41, because the phase jitter of
# a locked loop at 10 to 12 dB already pushes the locked statistics negative
# at 2.5.
COHERENCE_WEIGHT = {"gmsk": 8, "2rc_h14": 16, "3rc_h12": 8}

RESEED_JUMP = 0x10000
WAIVED = 0x80000000
NEVER_HIGH = 0x7FFFFFFF
NEVER_LOW = -0x80000000


def register_text(value):
    return "%d" % value if value >= 0 else "0x%08x" % (value & 0xFFFFFFFF)


def freq_schedule(schedule):
    """FREQ_SCHEDULE word from (steps, step_shift, length_shift, step_length)."""
    if schedule is None:
        return 0
    steps, step_shift, length_shift, step_length = schedule
    if not (0 <= steps <= 7 and 0 <= step_shift <= 3 and 0 <= length_shift <= 3 and 0 <= step_length <= 0xFFFF):
        raise RuntimeError("frequency schedule %s out of range" % (schedule,))
    return steps | step_shift << 4 | length_shift << 8 | step_length << 16


# frequency pulse and phase response

def gauss_antiderivative(u):
    qu = 0.5 * erfc(u / math.sqrt(2.0))
    return u * qu - np.exp(-0.5 * u * u) / math.sqrt(2.0 * math.pi)


def make_phase_response(shape, length, bt=None):
    if shape == "rec":
        def q(t):
            t = np.asarray(t, dtype=float)
            return np.clip(t, 0.0, length) / (2.0 * length)
        return q
    if shape == "rc":
        def q(t):
            t = np.clip(np.asarray(t, dtype=float), 0.0, length)
            return t / (2.0 * length) - np.sin(2.0 * math.pi * t / length) / (4.0 * math.pi)
        return q
    if shape == "gauss":
        k = 2.0 * math.pi * bt / math.sqrt(math.log(2.0))
        centre = length / 2.0

        def raw(t):
            # integral of the gaussian-filtered rectangle, before truncation
            a = k * (t - centre - 0.5)
            b = k * (t - centre + 0.5)
            return (gauss_antiderivative(a) - gauss_antiderivative(b)) / (2.0 * k)

        base = raw(0.0)
        area = raw(float(length)) - base

        def q(t):
            t = np.clip(np.asarray(t, dtype=float), 0.0, length)
            return 0.5 * (raw(t) - base) / area
        return q
    raise ValueError(shape)


# pam components
#
# A component is a real pulse on the fine grid starting at t = 0 and a
# pseudo-symbol exp(j pi (const + sum_k cum[k] * sum_{m<=i} gamma_k[m]
# + sum_{k,d} win[k][d] * gamma_k[i-d])), where gamma_0 and gamma_1 are the
# binary digits of the symbol mapped to +-1.

class Component:
    def __init__(self, pulse, cum, win, const):
        self.pulse = np.asarray(pulse)
        self.cum = tuple(cum)
        self.win = np.array(win, dtype=float)
        self.const = float(const)

    def energy(self):
        return float(np.sum(np.abs(self.pulse) ** 2)) / OVERSAMPLE

    def duration(self):
        nz = np.nonzero(np.abs(self.pulse) > 1e-9)[0]
        if len(nz) == 0:
            return 0
        return int(math.ceil((nz[-1] + 1) / OVERSAMPLE - 1e-9))

    def memory(self):
        cols = np.nonzero(np.any(np.abs(self.win) > 1e-9, axis=0))[0]
        return int(cols[-1]) + 1 if len(cols) else 1


def fine_time(symbols):
    return np.arange(symbols * OVERSAMPLE) / OVERSAMPLE


def laurent_binary(q, length, h, digit, span):
    """Laurent components of a binary cpm with index h on digit `digit`."""
    t = fine_time(span)
    comps = []
    if abs(h - round(h)) < 1e-12:
        # integer index, expand prod(cos + j gamma sin) directly
        hi = round(h)

        def sn(x):
            return np.sin(2.0 * math.pi * hi * q(x)) * ((x >= 0) & (x < length))

        def cs(x):
            v = np.cos(2.0 * math.pi * hi * q(x))
            return np.where(x < 0, 1.0, v)

        sign_tail = math.cos(math.pi * hi)
        for size in range(0, length + 1):
            for subset in itertools.combinations(range(length), size):
                if size and subset[0] != 0:
                    continue
                last = max(subset) if subset else 0
                pulse = np.zeros_like(t)
                for interval in range(0, length - last):
                    if not subset and interval > 0:
                        break
                    sel = (t >= interval) & (t < interval + 1)
                    tt = t[sel]
                    v = np.full_like(tt, sign_tail ** (interval - length + 1) / sign_tail)
                    for d in subset:
                        v = v * sn(tt + d)
                    for o in range(interval - length + 1, interval + 1):
                        if -o not in subset:
                            v = v * cs(tt - o)
                    pulse[sel] = v
                win = np.zeros((2, length + 2))
                for d in subset:
                    win[digit][d] = 0.5
                cum = [0.0, 0.0]
                cum[digit] = hi
                comps.append(Component(pulse, cum, win, 0.0))
        return comps

    def s_fn(x):
        x = np.asarray(x, dtype=float)
        out = np.zeros_like(x)
        a = (x >= 0) & (x < length)
        b = (x >= length) & (x < 2 * length)
        out[a] = np.sin(2.0 * math.pi * h * q(x[a]))
        out[b] = np.sin(math.pi * h - 2.0 * math.pi * h * q(x[b] - length))
        return out / math.sin(math.pi * h)

    for k in range(2 ** (length - 1)):
        beta = [(k >> (n - 1)) & 1 for n in range(1, length)]
        pulse = s_fn(t)
        for n in range(1, length):
            pulse = pulse * s_fn(t + n + length * beta[n - 1])
        win = np.zeros((2, length + 2))
        for n in range(1, length):
            win[digit][n] = -h * beta[n - 1]
        cum = [0.0, 0.0]
        cum[digit] = h
        comps.append(Component(pulse, cum, win, 0.0))
    return comps


def shift_component(win, cum, delay):
    """Pseudo-symbol of index i - delay, written at index i."""
    width = win.shape[1]
    out = np.zeros((2, width + delay))
    out[:, delay:delay + width] = win
    for k in range(2):
        out[k, :delay] -= cum[k]
    return out


def canonical(comp):
    win = comp.win.copy()
    const = comp.const
    floor = np.floor(win + 1e-9)
    win = win - floor
    win[np.abs(win) < 1e-9] = 0.0
    const += float(np.sum(floor))
    return win, const


def merge(comps):
    width = max(c.win.shape[1] for c in comps)
    groups = {}
    for c in comps:
        win, const = canonical(c)
        padded = np.zeros((2, width))
        padded[:, :win.shape[1]] = win
        key = tuple(np.round(padded.flatten() * 1e6).astype(int))
        pulse = c.pulse * np.exp(1j * math.pi * const)
        if key in groups:
            groups[key][1] = groups[key][1] + pulse
        else:
            groups[key] = [padded, pulse, c.cum]
    merged = []
    for padded, pulse, cum in groups.values():
        if np.max(np.abs(pulse)) < 1e-9:
            continue
        peak = pulse[np.argmax(np.abs(pulse))]
        rotation = peak / abs(peak)
        real_pulse = pulse / rotation
        if np.max(np.abs(real_pulse.imag)) > 1e-9 * np.max(np.abs(real_pulse)):
            raise RuntimeError("merged pulse is not real")
        merged.append(Component(real_pulse.real, cum, padded,
                                math.atan2(rotation.imag, rotation.real) / math.pi))
    return merged


def pam_components(mode):
    q = make_phase_response(mode["shape"], mode["length"], mode.get("bt"))
    length, h = mode["length"], mode["h"]
    span = 2 * length + 2
    if mode["m"] == 2:
        comps = laurent_binary(q, length, h, 0, span)
        return q, sorted(merge(comps), key=lambda c: -c.energy())
    first = laurent_binary(q, length, h, 0, span)
    second = laurent_binary(q, length, 2 * h, 1, span)
    products = []
    for a in first:
        for b in second:
            for delay in range(-span, span):
                if delay >= 0:
                    pb = np.zeros_like(b.pulse)
                    pb[:len(pb) - delay * OVERSAMPLE] = b.pulse[delay * OVERSAMPLE:]
                    pulse = a.pulse * pb
                    wa = a.win
                    wb = shift_component(b.win, b.cum, delay)
                else:
                    pa = np.zeros_like(a.pulse)
                    pa[:len(pa) + delay * OVERSAMPLE] = a.pulse[-delay * OVERSAMPLE:]
                    pulse = pa * b.pulse
                    wa = shift_component(a.win, a.cum, -delay)
                    wb = b.win
                if np.max(np.abs(pulse)) < 1e-12:
                    continue
                width = max(wa.shape[1], wb.shape[1])
                win = np.zeros((2, width))
                win[:, :wa.shape[1]] += wa
                win[:, :wb.shape[1]] += wb
                cum = (a.cum[0] + b.cum[0], a.cum[1] + b.cum[1])
                products.append(Component(pulse, cum, win, a.const + b.const))
    return q, sorted(merge(products), key=lambda c: -c.energy())


# reference modulator and pam reconstruction

def symbol_digits(u, m):
    if m == 2:
        return [2 * u - 1, np.zeros_like(u)]
    return [2 * (u & 1) - 1, 2 * (u >> 1) - 1]


def direct_signal(q, h, m, u, t):
    alpha = 2 * u - (m - 1)
    phase = np.zeros_like(t)
    for i, a in enumerate(alpha):
        phase += 2.0 * math.pi * h * a * q(t - i)
    return np.exp(1j * phase)


def pseudo_symbols(comp, u, m):
    gam = symbol_digits(u, m)
    n = len(u)
    angle = np.full(n, comp.const)
    for k in range(2):
        angle += comp.cum[k] * np.cumsum(gam[k])
        for d in range(comp.win.shape[1]):
            if comp.win[k][d] == 0.0:
                continue
            shifted = np.zeros(n)
            shifted[d:] = gam[k][:n - d] if d else gam[k]
            valid = np.arange(n) >= d
            angle += np.where(valid, comp.win[k][d] * shifted, 0.0)
    return np.exp(1j * math.pi * angle)


def pam_signal(comps, u, m, t):
    out = np.zeros(len(t), dtype=complex)
    for c in comps:
        b = pseudo_symbols(c, u, m)
        for i in range(len(u)):
            k = np.round((t - i) * OVERSAMPLE).astype(int)
            ok = (k >= 0) & (k < len(c.pulse))
            out[ok] += b[i] * c.pulse[k[ok]]
    return out


# tilted-phase trellis

def table_angles(comp, mode):
    """Angle of a pulse as a function of (phase sum, recent symbols)."""
    h, m = mode["h"], mode["m"]
    tilt = round(8 * h * (m - 1))
    base = 8.0 * comp.const - tilt - 8.0 * float(np.sum(comp.win))
    coeff = 16.0 * comp.win
    return base, coeff, tilt


def build_trellis(comps, mode):
    h, m = mode["h"], mode["m"]
    detect = mode["detect"]
    memory = max(comps[p].memory() for p in detect)
    step = round(16 * h)
    if abs(16 * h - step) > 1e-9:
        raise RuntimeError("modulation index is not on the pi/8 grid")
    phases = 16 // math.gcd(16, step)
    states = phases * m ** (memory - 1)
    if states > 16:
        raise RuntimeError("trellis needs %d states" % states)
    table = []
    for e in range(states):
        phase_e = e % phases
        digits_e = [(e // phases // m ** k) % m for k in range(memory - 1)]
        row = []
        for j in range(m):
            if memory == 1:
                u = j
                recent = [u]
                phase_s = (phase_e - j) % phases
                start = phase_s
                total = phase_e
            else:
                u = digits_e[0]
                digits_s = digits_e[1:] + [j]
                phase_s = (phase_e - j) % phases
                start = phase_s + phases * sum(d * m ** k for k, d in enumerate(digits_s))
                recent = [u] + digits_s
                total = phase_s + sum(digits_s) + u
            angles = []
            for p in range(4):
                comp = comps[p]
                base, coeff, tilt = table_angles(comp, mode)
                if p in detect or comp.memory() <= memory:
                    value = base + step * total
                    for d in range(coeff.shape[1]):
                        if d >= len(recent):
                            if np.any(coeff[:, d] != 0):
                                raise RuntimeError("pulse memory exceeds trellis")
                            continue
                        sym = recent[d]
                        bits = (sym & 1, sym >> 1)
                        value += coeff[0][d] * bits[0] + coeff[1][d] * bits[1]
                    if abs(value - round(value)) > 1e-6:
                        raise RuntimeError("angle not on the pi/8 grid")
                    angles.append(int(round(value)) % 16)
                else:
                    angles.append(0)
            row.append((start, u, angles))
        table.append(row)
    return dict(states=states, memory=memory, phases=phases, tilt=round(8 * h * (m - 1)),
                bps=1 if m == 2 else 2, table=table)


def check_trellis(trellis, m):
    states, table = trellis["states"], trellis["table"]
    for e in range(states):
        if len(table[e]) != m:
            raise RuntimeError("state %d has %d predecessors" % (e, len(table[e])))
        pairs = {(s, u) for s, u, _ in table[e]}
        if len(pairs) != m:
            raise RuntimeError("state %d has repeated branches" % e)
    successors = {s: set() for s in range(states)}
    for e in range(states):
        for s, _, _ in table[e]:
            successors[s].add(e)
    frontiers = [{s} for s in range(states)]
    for _ in range(4):
        frontiers = [set().union(*(successors[x] for x in f)) for f in frontiers]
        if all(len(f) == states for f in frontiers):
            return
    raise RuntimeError("the states do not all reach every state in exactly K <= 4 symbols")


# quantisation

def quantise_taps(comps):
    samples = [c.pulse[::OVERSAMPLE // 4][:TAPS] for c in comps[:4]]
    for c in comps[:4]:
        if c.duration() > 5:
            raise RuntimeError("pulse longer than five symbols")
    peak = max(np.max(np.abs(s)) for s in samples)
    scale = 32767.0 / peak
    taps = [np.round(s * scale).astype(int) for s in samples]
    return taps, scale


def profile_words(trellis, taps, weight):
    words = []
    header = trellis["bps"] | (trellis["states"] << 2) | (trellis["tilt"] << 8) | (weight << 12)
    words.append((0x000, header))
    for p in range(4):
        for t in range(0, TAPS, 2):
            lo = int(taps[p][t]) & 0xFFFF
            hi = int(taps[p][t + 1]) & 0xFFFF
            words.append((4 * (1 + 10 * p + t // 2), lo | (hi << 16)))
    for e in range(16):
        for j in range(4):
            if e < trellis["states"] and j < len(trellis["table"][e]):
                s, u, angles = trellis["table"][e][j]
                word = s | (u << 4)
                for p in range(4):
                    word |= angles[p] << (8 + 4 * p)
            else:
                word = 0
            words.append((4 * (64 + 4 * e + j), word))
    return words


# double-precision receiver pieces used by the checks

def filter_outputs(taps, line, symbols, offset):
    out = np.zeros((len(taps), symbols), dtype=complex)
    for p, g in enumerate(taps):
        for i in range(symbols):
            start = 4 * i + offset
            seg = np.zeros(TAPS, dtype=complex)
            lo = max(start, 0)
            hi = min(start + TAPS, len(line))
            if hi > lo:
                seg[lo - start:hi - start] = line[lo:hi]
            out[p, i] = np.dot(g, seg) / 65536.0
    return out


def rot(v, angle):
    return v * np.exp(-1j * math.pi * angle / 8.0)


def viterbi(trellis, ontime, detect, depth=31):
    states, table, tilt = trellis["states"], trellis["table"], trellis["tilt"]
    symbols = ontime.shape[1]
    metric = np.zeros(states)
    survivor = [[] for _ in range(states)]
    for i in range(symbols):
        shift = (-(i % 16) * tilt) % 16
        new_metric = np.empty(states)
        new_surv = []
        for e in range(states):
            best = None
            for j, (s, u, angles) in enumerate(table[e]):
                lam = sum(rot(ontime[p, i], (angles[p] + shift) % 16).real for p in detect)
                cand = metric[s] + lam
                if best is None or cand > best[0]:
                    best = (cand, s, u)
            new_metric[e] = best[0]
            new_surv.append(survivor[best[1]] + [best[2]])
        metric = new_metric
        survivor = new_surv
    return survivor[int(np.argmax(metric))]


def true_angles(comp, mode, u):
    b = pseudo_symbols(comp, u, mode["m"])
    return np.angle(b) * 8.0 / math.pi


def modulate(q, mode, u, offset_quarters=0.0, phase=0.0, freq=0.0, lead=0):
    """Filter-line samples at 4 per symbol; symbol 0 starts at sample 0."""
    n = len(u)
    k = np.arange(4 * (n + 6))
    t = (k - offset_quarters) / 4.0
    padded = np.concatenate([u, np.zeros(8, dtype=int)])
    s = direct_signal(q, mode["h"], mode["m"], padded[:n], t)
    s = s * np.exp(1j * (phase + 2.0 * math.pi * freq * t))
    return AMPLITUDE * s


# checks and slopes

def check_pam(q, comps, mode, rng):
    u = rng.integers(0, mode["m"], 40)
    t = np.arange(12 * OVERSAMPLE, 28 * OVERSAMPLE) / OVERSAMPLE
    ref = direct_signal(q, mode["h"], mode["m"], u, t)
    rec = pam_signal(comps, u, mode["m"], t)
    return float(np.max(np.abs(ref - rec)))


def detector_errors(taps, trellis, comps, mode, line, u, symbols):
    ontime = filter_outputs(taps, line, symbols, 0)
    early = filter_outputs(taps, line, symbols, -1)
    late = filter_outputs(taps, line, symbols, 1)
    mid = filter_outputs(taps, line, symbols, 2)
    tilt = trellis["tilt"]
    angles = [true_angles(comps[p], mode, u[:symbols]) for p in range(4)]
    ted, ped, fdd, mon, ted_nc, vq = [], [], [], [], [], []
    nc_pulses = mode.get("ted_nc", mode["ted"])
    qref = 0.0 + 0.0j
    qpath = 0.0 + 0.0j
    f = mode["fdd"]
    mp = mode["monitor"]
    for i in range(1, symbols):
        ia = i - 1
        dl = late[:, ia] - early[:, ia]
        a = [angles[p][ia] for p in range(4)]
        ted.append(sum(rot(dl[p], a[p]).real for p in mode["ted"]))
        ped.append(sum(rot(ontime[p, ia], a[p]).imag for p in mode["ped"]))
        x0 = mid[f, ia]
        d0 = early[f, i] - late[f, ia]
        x1 = ontime[f, i]
        d1 = late[f, i] - early[f, i]
        fdd.append((np.conj(x0) * d0 + np.conj(x1) * d1).imag / 65536.0)
        dy = rot(dl[mp], a[mp])
        y = rot(ontime[mp, ia], a[mp])
        mon.append((np.conj(qref) * dy).real / 65536.0)
        vq.append((np.conj(qref) * y).imag / 65536.0)
        qref = qref + (y - qref) / 8.0
        # noncoherent ted with the start-state reference along the true path
        dy_nc = sum(rot(dl[p], a[p]) for p in nc_pulses)
        ted_nc.append((np.conj(qpath) * dy_nc).real / 32768.0)
        r = sum(rot(ontime[p, ia], a[p]) for p in mode["detect"]) / 16.0
        qpath = qpath + (r - qpath) / 8.0
    return [np.array(x) for x in (ted, ped, fdd, mon, ted_nc, vq)]


def slopes(q, taps, trellis, comps, mode, rng):
    symbols = 400
    u = rng.integers(0, mode["m"], symbols + 8)
    skip = 40
    step = 0.05

    def mean_errors(**kw):
        line = modulate(q, mode, u, **kw)
        e = detector_errors(taps, trellis, comps, mode, line, u, symbols)
        return [float(np.mean(x[skip:])) for x in e]

    plus = mean_errors(offset_quarters=step)
    minus = mean_errors(offset_quarters=-step)
    ted_quarter = (plus[0] - minus[0]) / (2 * step)
    mon_quarter = (plus[3] - minus[3]) / (2 * step)
    nc_quarter = (plus[4] - minus[4]) / (2 * step)
    dphi = 0.02
    plus = mean_errors(phase=dphi)
    minus = mean_errors(phase=-dphi)
    ped = (plus[1] - minus[1]) / (2 * dphi)
    dnu = 0.01
    plus = mean_errors(freq=dnu)
    minus = mean_errors(freq=-dnu)
    fdd = (plus[2] - minus[2]) / (2 * dnu)
    # vq peaks near 0.01 cycles per symbol, so its slope needs a smaller step
    dnu = 0.001
    plus = mean_errors(freq=dnu)
    minus = mean_errors(freq=-dnu)
    vq = (plus[5] - minus[5]) / (2 * dnu)
    return ted_quarter, mon_quarter, nc_quarter, ped, fdd, vq


def gain_register(value):
    if value <= 0:
        raise RuntimeError("gain must be positive")
    shift = 0
    while shift < 31 and value * 2 ** (shift + 1) <= 65535:
        shift += 1
    mantissa = int(round(value * 2 ** shift))
    if mantissa > 65535 or mantissa == 0:
        raise RuntimeError("gain %g out of range" % value)
    return mantissa, shift, mantissa / 2 ** shift


def second_order(bandwidth, zeta=1.0 / math.sqrt(2.0)):
    theta = bandwidth / (zeta + 0.25 / zeta)
    den = 1.0 + 2.0 * zeta * theta + theta * theta
    return 4.0 * zeta * theta / den, 4.0 * theta * theta / den


def noiseless_check(q, taps, trellis, mode, rng):
    symbols = 600
    u = rng.integers(0, mode["m"], symbols + 8)
    line = modulate(q, mode, u)
    ontime = filter_outputs(taps, line, symbols, 0)
    decided = np.array(viterbi(trellis, ontime, mode["detect"]))
    errors = int(np.sum(decided[8:symbols - 40] != u[8:symbols - 40]))
    lam = 0.0
    for i in range(symbols):
        lam = max(lam, sum(abs(ontime[p, i]) for p in mode["detect"]))
    return errors, lam


def write_profile(path, words, name):
    with open(path, "w") as f:
        f.write("# generated by scripts/gen_coefficients.py, mode %s\n" % name)
        for offset, data in words:
            f.write("%03x %08x\n" % (offset, data))


def mask(pulses):
    return sum(1 << p for p in pulses)


def build_mode(name, outdir, log):
    mode = MODES[name]
    rng = np.random.default_rng(12345)
    q, comps = pam_components(mode)
    error = check_pam(q, comps, mode, rng)
    if error > 1e-6:
        raise RuntimeError("%s: pam expansion error %.3g" % (name, error))
    energies = [c.energy() for c in comps]
    total = sum(energies)
    cums = {c.cum for c in comps}
    if len(cums) != 1:
        raise RuntimeError("%s: components disagree on the phase term" % name)
    trellis = build_trellis(comps, mode)
    check_trellis(trellis, mode["m"])
    taps, scale = quantise_taps(comps)
    words = profile_words(trellis, taps, COHERENCE_WEIGHT[name])
    errors, lam = noiseless_check(q, taps, trellis, mode, rng)
    if errors:
        raise RuntimeError("%s: %d errors on noiseless data" % (name, errors))
    ted_q, mon_q, nc_q, ped, fdd, vq = slopes(q, taps, trellis, comps, mode, rng)
    if min(ted_q, mon_q, nc_q, ped, fdd, vq) <= 0:
        raise RuntimeError("%s: detector slope is not positive" % name)

    log.write("%s: %d components, energy share of four kept %s\n" % (
        name, len(comps), " ".join("%.4f" % (e / total) for e in energies[:4])))
    log.write("  durations %s, memory %s, %d states, tilt %d, pam error %.2e\n" % (
        [c.duration() for c in comps[:4]], [c.memory() for c in comps[:4]],
        trellis["states"], trellis["tilt"], error))

    bm_shift = 0
    while bm_shift < 15 and lam / 2 ** bm_shift > 2047:
        bm_shift += 1

    lines = []
    lines.append("# generated by scripts/gen_coefficients.py, mode %s" % name)
    lines.append("# keys: mask and pulse fields as in CTRL; kp_* detector slopes at |r| = %d "
                 "in error units per input sample (ted, monitor, ted_nc of the noncoherent build), per radian (ped) and per "
                 "cycle per symbol (fdd, vq); gamma_* step sizes in loop units per error unit; "
                 "gain_* register values (mantissa 15:0, shift 20:16); *_acq and *_trk the "
                 "acquisition and tracking gains at bandwidths bt_*_acq and bt_*_trk "
                 "(phase2/phint2 second order, zeta 0.707); threshold_* register values for a "
                 "window of lock_window symbols, threshold_freq and threshold_phase signed "
                 "with 0x80000000 waiving the condition, threshold_false_high and threshold_false_low "
                 "the signed false-lock band (0x7fffffff and 0x80000000 for none); reseed_windows the "
                 "false-lock windows in a row that re-seed from tracking (LOCK_WINDOW bits 17:16); "
                 "refine_windows the judged windows in states 3 and 1 after which a channel is re-seeded "
                 "back to state 0, 0 for no limit (LOCK_WINDOW bits 23:20); "
                 "ref_floor the signed REF_FLOOR register value for the window (0x80000000 for none) and "
                 "floor_windows the windows below it in states 3 and 1 that re-seed, 0 for off (LOCK_WINDOW bits 19:18); "
                 "loss_windows the bad windows that end tracking (LOCK_WINDOW bits 25:24); "
                 "freq_schedule the FREQ_SCHEDULE register value; reseed_jump in input samples (16 fraction "
                 "bits); *_nc keys for the noncoherent build, whose "
                 "frequency loop runs on vq in states 1 and 2 at the tracking gain, which gives it "
                 "bandwidth bt_freq_nc_vq" % AMPLITUDE)
    lines.append("amplitude %d" % AMPLITUDE)
    lines.append("tap_scale %.6f" % scale)
    lines.append("detect_mask 0x%x" % mask(mode["detect"]))
    if "detect_nc" in mode:
        lines.append("detect_mask_nc 0x%x" % mask(mode["detect_nc"]))
    lines.append("ted_mask 0x%x" % mask(mode["ted"]))
    lines.append("ted_mask_nc 0x%x" % mask(mode.get("ted_nc", mode["ted"])))
    lines.append("ped_mask 0x%x" % mask(mode["ped"]))
    lines.append("fdd_pulse %d" % mode["fdd"])
    lines.append("monitor_pulse %d" % mode["monitor"])
    lines.append("bm_shift %d" % bm_shift)
    nc_shift = 0
    while nc_shift < 15 and (lam / 16.0) ** 2 / 2 ** (15 + nc_shift) > 2047:
        nc_shift += 1
    lines.append("bm_shift_nc %d" % nc_shift)
    coherent, noncoherent = TUNING[name]["coherent"], TUNING[name]["noncoherent"]
    lines.append("lock_window %d" % coherent["window"])
    lines.append("lock_window_nc %d" % noncoherent["window"])
    lines.append("reseed_jump 0x%x" % RESEED_JUMP)
    for sps in SPS_LIST:
        jump = noncoherent.get("jump")
        lines.append("reseed_jump_nc_sps%d 0x%x" % (
            sps, RESEED_JUMP if jump is None else round(jump * sps * 65536)))
    coherent.setdefault("phase2", coherent["phase"])
    for loop_name in ("timing", "freq", "phase", "phase2"):
        acq, trk = coherent[loop_name]
        lines.append("bt_%s_acq %g" % (loop_name, acq))
        lines.append("bt_%s_trk %g" % (loop_name, trk))
    for loop_name in ("timing", "freq"):
        acq, trk = noncoherent[loop_name]
        lines.append("bt_%s_nc_acq %g" % (loop_name, acq))
        lines.append("bt_%s_nc_trk %g" % (loop_name, trk))
    lines.append("kp_ped %.6g" % ped)
    lines.append("kp_fdd %.6g" % fdd)
    lines.append("kp_vq %.6g" % vq)
    lines.append("bt_freq_nc_vq %.3g" % (noncoherent["freq"][1] * vq / fdd))
    for sps in SPS_LIST:
        lines.append("kp_ted_sps%d %.6g" % (sps, ted_q * 4.0 / sps))
        lines.append("kp_monitor_sps%d %.6g" % (sps, mon_q * 4.0 / sps))
        lines.append("kp_ted_nc_sps%d %.6g" % (sps, nc_q * 4.0 / sps))

    def put_gain(key, value):
        mantissa, shift, actual = gain_register(value)
        lines.append("gamma_%s %.9g" % (key, value))
        lines.append("gain_%s 0x%08x" % (key, mantissa | (shift << 16)))
        if abs(actual / value - 1.0) > 0.01:
            raise RuntimeError("gain %s quantised badly" % key)

    for sps in SPS_LIST:
        kp = ted_q * 4.0 / sps
        for bw in LOOP_BANDWIDTHS["timing"]:
            put_gain("timing_bt%g_sps%d" % (bw, sps), 4.0 * bw / kp * 65536.0)
            put_gain("timing_nc_bt%g_sps%d" % (bw, sps), 4.0 * bw / (nc_q * 4.0 / sps) * 65536.0)
        for bw in LOOP_BANDWIDTHS["freq"]:
            put_gain("freq_bt%g_sps%d" % (bw, sps), 4.0 * bw / fdd * 2.0 ** 32 / sps)
    cycles = 2.0 ** 32 / (2.0 * math.pi)
    for bw in LOOP_BANDWIDTHS["phase"]:
        put_gain("phase_bt%g" % bw, 4.0 * bw / ped * cycles)
        k1, k2 = second_order(bw)
        put_gain("phase2_bt%g" % bw, k1 / ped * cycles)
        put_gain("phint2_bt%g" % bw, k2 / ped * cycles)

    for stage, index in (("acq", 0), ("trk", 1)):
        for sps in SPS_LIST:
            bw = coherent["timing"][index]
            put_gain("timing_%s_sps%d" % (stage, sps), 4.0 * bw / (ted_q * 4.0 / sps) * 65536.0)
            bw = noncoherent["timing"][index]
            put_gain("timing_nc_%s_sps%d" % (stage, sps), 4.0 * bw / (nc_q * 4.0 / sps) * 65536.0)
            bw = coherent["freq"][index]
            put_gain("freq_%s_sps%d" % (stage, sps), 4.0 * bw / fdd * 2.0 ** 32 / sps)
            bw = noncoherent["freq"][index]
            put_gain("freq_nc_%s_sps%d" % (stage, sps), 4.0 * bw / fdd * 2.0 ** 32 / sps)
        bw = coherent["phase"][index]
        put_gain("phase_%s" % stage, 4.0 * bw / ped * cycles)
        k1, k2 = second_order(coherent["phase2"][index])
        put_gain("phase2_%s" % stage, k1 / ped * cycles)
        put_gain("phint2_%s" % stage, k2 / ped * cycles)

    def level(value, window):
        if value is None:
            return "0x%08x" % WAIVED
        return register_text(round(value * window))

    for suffix, tuning, kp_timing in (("", coherent, ted_q), ("_nc", noncoherent, nc_q)):
        window = tuning["window"]
        false_level = tuning.get("false_level")
        lines.append("threshold_freq%s %s" % (suffix, level(tuning["freq_level"], window)))
        lines.append("threshold_timing%s %d" % (suffix, round(kp_timing * 4.0 * tuning["timing_limit"] * window)))
        lines.append("threshold_phase%s %s" % (suffix, level(tuning.get("phase_level"), window)))
        high_level, low_level = tuning.get("false_band", (false_level, None if false_level is None else -false_level))
        high = NEVER_HIGH if high_level is None else round(high_level * window)
        low = NEVER_LOW if low_level is None else round(low_level * window)
        lines.append("threshold_false_high%s %s" % (suffix, register_text(high)))
        lines.append("threshold_false_low%s %s" % (suffix, register_text(low)))
        lines.append("reseed_windows%s %d" % (suffix, tuning.get("reseed_windows", 1)))
        lines.append("refine_windows%s %d" % (suffix, tuning["refine_windows"]))
        lines.append("ref_floor%s %s" % (suffix, level(tuning.get("floor_level"), window)))
        lines.append("floor_windows%s %d" % (suffix, tuning.get("floor_windows", 0)))
        lines.append("loss_windows%s %d" % (suffix, tuning.get("loss_windows", 1)))
        lines.append("freq_schedule%s 0x%08x" % (suffix, freq_schedule(tuning.get("schedule"))))

    write_profile(os.path.join(outdir, "profile_%s.txt" % name), words, name)
    with open(os.path.join(outdir, "loop_%s.txt" % name), "w") as f:
        f.write("\n".join(lines) + "\n")
    log.write("  noiseless errors 0, peak metric %.0f, bm_shift %d\n" % (lam, bm_shift))
    log.write("  kp ted %.4g per quarter symbol, ped %.4g, fdd %.4g, vq %.4g, monitor %.4g, "
              "noncoherent ted %.4g\n" % (ted_q, ped, fdd, vq, mon_q, nc_q))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default=os.path.join(
        os.path.dirname(os.path.abspath(__file__)), "..", "dv", "tests", "cases"))
    parser.add_argument("modes", nargs="*", default=list(MODES))
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    for name in args.modes:
        build_mode(name, args.out, sys.stdout)
    return 0


if __name__ == "__main__":
    sys.exit(main())
