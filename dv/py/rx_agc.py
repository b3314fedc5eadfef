#!/usr/bin/env python3
"""Automatic receive gain control on NumPy carriers (EVM, level, attack and release rules)."""

import sys
from pathlib import Path

import numpy as np

import rx

FULL_SCALE = rx.FULL_SCALE
COMPOSITE_RATE = rx.COMPOSITE_RATE
ATTEN_MAX = 63

# The stimulus holds the ADC input at 0 dB in units of 1/16 code
STIMULUS_SCALE = 16

# TDD pattern, two periods a frame, then continuous reception. Its last
# frames run with a high threshold that the carriers alone exceed at every
# code, to reach code 63, and then with the first settings again.
PERIOD = 12000
FRAME = 2 * PERIOD
TDD_FRAMES = 7
CONTINUOUS_FRAMES = 4
OVERLOAD_FRAMES = 2
RECOVERY_FRAMES = 3
OVERLOAD_HIGH_DBFS = -60.0

# dr_rx_agc sits behind the top-level input register and the one of
# dr_rx_path, so its D is 2, and an input on the path's adc_data in cycle k
# shows its decision on rx_atten in cycle k + 8
PORT_DELAY = 2
DECISION_DELAY = 7
START_CYCLE = 16

# Levels in dBFS of a full-scale complex exponential, and the placement of
# the blocker
LEAKAGE_DBFS = 20.0
LOW_DBFS = -18.0
BLOCKER_DEVIATION = 250e3
FOLD_MARGIN = 1.5e6
BLOCKER_WIDTH = 2.4e6
BLOCKER_REJECTION_DB = 75.0
BLOCKER_RAMP = 512
LEAKAGE_RAMP = 256

# Inputs that one output sample depends on, in cycles, from the filter
# lengths of the downconverter (x3 21 taps, half-bands 47 taps per pass)
SPAN_CYCLES = {0: 80, 1: 218, 2: 494}

# Reference cycles of each carrier's samples, as schedule values s
REFERENCE_SLOTS = {
    0: ((2, 5, 8, 11), (0, 3, 6, 9), (1, 4, 7, 10), (0, 3, 6, 9)),
    1: ((2, 8), (3, 9), (4, 10), (0, 6)),
    2: ((8,), (9,), (10,), (0,)),
}
# The pair on the path's adc_data in cycle k enters dr_ddc in cycle k + 6
DDC_DELAY = 6

LEVEL_BLOCK = 64
LEVEL_MIN = 8
MIN_SYMBOLS = 8
TARGET_EVM_PERCENT = 1.0
TARGET_STEP_DB = 0.1


def dbfs_power(level_db):
    return 2**30 * 10 ** (level_db / 10)


# Stimulus

def chain_response_db(offsets, rate):
    """Gain of the downconverter's filters in dB at frequency offsets from
    the carrier centre, in floating point from the prototypes."""
    x3 = np.array(rx.X3_HALF + rx.X3_HALF[-2::-1], float)
    halfband = np.zeros(47)
    halfband[0:24:2] = rx.HALFBAND_HALF
    halfband[24::2] = rx.HALFBAND_HALF[::-1]
    halfband[23] = 32768

    def response(taps, rate_hz):
        n = np.arange(len(taps))
        phase = np.exp(-2j * np.pi * np.outer(offsets, n) / rate_hz)
        return np.abs(phase @ (taps / taps.sum()))

    gain = response(x3, COMPOSITE_RATE)
    for stage in range({0: 1, 1: 2, 2: 3}[int(rate)]):
        gain = gain * response(halfband, COMPOSITE_RATE / 3 / 2**stage)
    return 20 * np.log10(np.maximum(gain, 1e-12))


def place_blocker(plan, rng):
    """A blocker frequency that every carrier's filters reject by
    BLOCKER_REJECTION_DB over the blocker's width, and whose image at each
    carrier's rate falls FOLD_MARGIN clear of the occupied subcarriers."""
    grid = np.arange(-340e6, 340e6, 20e3)
    fit = np.ones(len(grid), bool)
    for rate, step in zip(plan["rates"], plan["steps"]):
        width = rx.RATES[int(rate)]
        offset = grid - rx.nco_frequency(int(step))
        folded = (offset + width / 2) % width - width / 2
        fit &= np.abs(folded) - width * rx.HALF_ACTIVE / rx.FFT_SIZE >= FOLD_MARGIN
        for edge in (-BLOCKER_WIDTH / 2, 0.0, BLOCKER_WIDTH / 2):
            fit &= chain_response_db(offset + edge, rate) <= -BLOCKER_REJECTION_DB
    if not np.any(fit):
        return None
    return float(rng.choice(grid[fit]))


def narrow_blocker(rng, count, frequency):
    """Frequency-modulated blocker with a constant envelope and a narrow
    deviation, so that its spectrum stays inside the fold margin."""
    noise = rng.standard_normal(count)
    spectrum = np.fft.fft(noise)
    offsets = np.fft.fftfreq(count, 1 / COMPOSITE_RATE)
    spectrum[np.abs(offsets) > BLOCKER_DEVIATION] = 0
    deviation = np.real(np.fft.ifft(spectrum))
    deviation *= BLOCKER_DEVIATION / np.sqrt(np.mean(deviation**2))
    phase = 2 * np.pi * np.cumsum(frequency + deviation) / COMPOSITE_RATE
    return np.exp(1j * phase)


def envelope(count, bursts, ramp):
    """Amplitude over composite samples for bursts of (first, end, dBFS) in
    cycles, each with raised-cosine ramps inside it."""
    shape = np.zeros(count)
    edge = 0.5 - 0.5 * np.cos(np.pi * (np.arange(ramp) + 0.5) / ramp)
    for first, end, level in bursts:
        start, stop = 2 * first, min(2 * end, count)
        if stop - start < 2 * ramp:
            continue
        gain = 10 ** (level / 20)
        shape[start:stop] = gain
        shape[start:start + ramp] = gain * edge
        shape[stop - ramp:stop] = gain * edge[::-1]
    return shape


def carriers_only(plan, seed, count):
    rng = np.random.default_rng(seed + 1000)
    total = np.zeros(count, complex)
    symbols = []
    level = 10 ** (rx.CARRIER_DBFS / 20)
    n = np.arange(count)
    for rate, step in zip(plan["rates"], plan["steps"]):
        factor = rx.decimation(rate)
        rows = rx.qam64(rng, (count // factor // (rx.FFT_SIZE + rx.CYCLIC_PREFIX))
                        * 2 * rx.HALF_ACTIVE).reshape(-1, 2 * rx.HALF_ACTIVE)
        symbols.append(rows)
        baseband = rx.ofdm(rows, factor)
        baseband = np.concatenate([baseband, np.zeros(max(0, count - len(baseband)))])[:count]
        total += level * baseband * np.exp(2j * np.pi * rx.nco_frequency(step) / COMPOSITE_RATE * n)
    return total, symbols


def receive_window(cycles, tx_start, tx_stop, guard_tx_rx, guard_rx_tx, continuous_from):
    """Window flag per path cycle from the TDD rules: switch points at every
    frame boundary from cycle 0, period position r restarting there, the
    guarded TX window closed, and the window held open from the continuous
    commit on."""
    k = np.arange(cycles)
    r = (k % FRAME) % PERIOD
    low = (tx_start - guard_rx_tx) % PERIOD
    length = tx_stop - tx_start + guard_tx_rx + guard_rx_tx
    guarded = (r - low) % PERIOD < length
    window = ~guarded | (k >= continuous_from)
    return window.astype(np.int64)


def generate(folder, seed):
    folder.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(seed)
    for _ in range(50):
        plan = rx.draw_plan(rng)
        blocker = place_blocker(plan, rng)
        if blocker is not None:
            break
    else:
        raise ValueError("no blocker frequency clear of every carrier's images")
    plan["blocker"] = blocker
    for c, (rate, step) in enumerate(zip(plan["rates"], plan["steps"])):
        print(f"carrier {c}: {rx.RATES[rate] / 1e6:.2f} MS/s at "
              f"{rx.nco_frequency(step) / 1e6:+.2f} MHz, gain 0x{plan['gains'][c]:04x}")
    print(f"blocker at {blocker / 1e6:+.2f} MHz")

    cycles = (TDD_FRAMES + CONTINUOUS_FRAMES + OVERLOAD_FRAMES + RECOVERY_FRAMES) * FRAME
    continuous_from = TDD_FRAMES * FRAME
    overload_from = continuous_from + CONTINUOUS_FRAMES * FRAME
    recovery_from = overload_from + OVERLOAD_FRAMES * FRAME
    count = 2 * cycles
    tx_start = int(rng.integers(1000, PERIOD - 5000))
    tx_stop = tx_start + int(rng.integers(1500, 2500))
    guard_tx_rx, guard_rx_tx = (int(g) for g in rng.integers(40, 300, 2))
    offset = int(rng.integers(-200, 200))
    window = receive_window(cycles, tx_start, tx_stop, guard_tx_rx, guard_rx_tx, continuous_from)
    frame_start = (np.arange(cycles) % FRAME == 0).astype(np.int64)

    # High threshold on the block peak, low threshold on the block mean
    high_dbfs = rng.uniform(-7.0, -5.0)
    high = int(round(dbfs_power(high_dbfs)))
    low = int(round(dbfs_power(LOW_DBFS)))

    # One clipping blocker in the TDD windows, then a blocker above the high
    # threshold that never clips and a clipping one in continuous reception
    for _ in range(100):
        first = PERIOD + (tx_stop + guard_tx_rx + int(rng.integers(300, 2000))) % PERIOD
        if window[first] and window[first + 1000]:
            break
    else:
        raise ValueError("no start for the blocker inside a receive window")
    bursts = [
        (first, first + int(rng.integers(PERIOD, 3 * PERIOD // 2)), rng.uniform(2.0, 4.0)),
    ]
    start = continuous_from + int(rng.integers(4000, 8000))
    bursts.append((start, start + int(rng.integers(8000, 12000)),
                   high_dbfs + rng.uniform(1.5, 2.5)))
    start = continuous_from + int(rng.integers(40000, 46000))
    bursts.append((start, start + int(rng.integers(6000, 10000)), rng.uniform(2.0, 4.0)))

    leakage_bursts = [(p * PERIOD + tx_start, p * PERIOD + tx_stop, LEAKAGE_DBFS)
                      for p in range(continuous_from // PERIOD)]

    carriers, symbols = carriers_only(plan, seed, count)
    peak = np.max(np.abs(carriers) ** 2) * 2**30
    if peak >= high / 1.25:
        raise ValueError(f"carriers alone peak at {10 * np.log10(peak / 2**30):.1f} dBFS, "
                         f"too close to the high threshold")
    n = np.arange(count)
    leakage_frequency = rng.uniform(-300e6, 300e6)
    x = (carriers
         + envelope(count, bursts, BLOCKER_RAMP) * narrow_blocker(rng, count, blocker)
         + envelope(count, leakage_bursts, LEAKAGE_RAMP)
         * np.exp(2j * np.pi * leakage_frequency / COMPOSITE_RATE * n))
    i = np.round(x.real * FULL_SCALE * STIMULUS_SCALE).astype(np.int64)
    q = np.round(x.imag * FULL_SCALE * STIMULUS_SCALE).astype(np.int64)

    side = window + 2 * frame_start
    lines = [f"cycles {cycles}"]
    for c in range(4):
        lines.append(f"carrier {c} 1 {plan['rates'][c]} {plan['gains'][c]} {plan['steps'][c]}")
    lines.append(f"timing {guard_tx_rx} {guard_rx_tx} {offset}")
    lines.append(f"quiet_limit {(PERIOD - (tx_stop - tx_start) - guard_tx_rx - guard_rx_tx) // 2}")
    lines.append(f"commit 0 0 {high} {low}")
    lines.append(f"commit {continuous_from} 1 {high} {low}")
    lines.append(f"commit {overload_from} 1 {int(round(dbfs_power(OVERLOAD_HIGH_DBFS)))} {low}")
    lines.append(f"commit {recovery_from} 1 {high} {low}")
    lines.append("data")
    table = np.stack([i[0::2], q[0::2], i[1::2], q[1::2], side], axis=1)
    with open(folder / "stimulus.txt", "w") as handle:
        handle.write("\n".join(lines) + "\n")
        np.savetxt(handle, table, fmt="%d")
    np.savez(folder / "plan.npz", rates=plan["rates"], steps=plan["steps"], gains=plan["gains"],
             blocker=blocker, stimulus=table, bursts=np.array(bursts), seed=seed,
             **{f"symbols{c}": s for c, s in enumerate(symbols)})
    print(f"{cycles} cycles, TX window {tx_start} to {tx_stop} of {PERIOD}, guards {guard_tx_rx} "
          f"and {guard_rx_tx}, continuous from {continuous_from}")
    print(f"high threshold {high_dbfs:.1f} dBFS, low {LOW_DBFS:.1f} dBFS, carriers alone peak "
          f"{10 * np.log10(peak / 2**30):.1f} dBFS")
    for first, end, level in bursts:
        print(f"blocker {first} to {end} at {level:+.1f} dBFS")
    print(f"leakage at {LEAKAGE_DBFS:+.0f} dBFS in every TX window of the TDD frames")
    print(f"high threshold {OVERLOAD_HIGH_DBFS:.0f} dBFS from {overload_from}, back from "
          f"{recovery_from}")


# Recording

def load(folder):
    run = {"commits": []}
    for line in (folder / "run.txt").read_text().splitlines():
        words = line.split()
        if words[0] == "agc":
            names = ("block_log2", "latency", "attack_step", "release_step", "quiet_blocks")
            run.update({name: int(value) for name, value in zip(names, words[1:])})
        elif words[0] == "commit":
            run["commits"].append(tuple(int(w) for w in words[1:5]))
        elif words[0] == "stalls":
            run["stalls"] = [int(w) for w in words[1:]]
        else:
            run[words[0]] = int(words[1])
    with np.load(folder / "plan.npz") as data:
        plan = {name: data[name] for name in data.files}
    table = np.loadtxt(folder / "cycles.txt", dtype=np.int64)
    beats = np.loadtxt(folder / "beats.txt", dtype=np.int64).reshape(-1, 5)
    first = int(table[0, 0])
    if first != -run["start"] or np.any(np.diff(table[:, 0]) != 1):
        raise ValueError("the cycle record is not one line per cycle from the first after reset")
    names = ("i0", "q0", "i1", "q1", "overrange", "window", "frame_start", "atten", "attack",
             "release", "overload", "overload_status")
    rec = {name: table[:, n + 1] for n, name in enumerate(names)}
    rec["first"] = first
    rec["beats"] = {c: beats[beats[:, 0] == c][:, 1:] for c in range(4)}
    return {"run": run, "plan": plan, "rec": rec}


# Gain control rules

def measurement(data):
    """Per input cycle of the path: counted, live, hit, close, block ends
    with their high and quiet flags, and the commits. None of it depends on
    the control state."""
    run, rec = data["run"], data["rec"]
    total = len(rec["window"])
    first = rec["first"]
    cycle = np.arange(total) + first
    counted = rec["window"].astype(bool) & (cycle >= 0)
    live = cycle >= 0
    commit_input = {}
    high_threshold = np.zeros(total, np.int64)
    low_threshold = np.zeros(total, np.int64)
    for at, continuous, high, low in run["commits"]:
        live[(cycle >= at - 6) & (cycle < at)] = False
        commit_input[at - 6 - first] = continuous
        high_threshold[at - 6 - first:] = high
        low_threshold[at - 6 - first:] = low
    power = rec["i0"] ** 2 + rec["q0"] ** 2, rec["i1"] ** 2 + rec["q1"] ** 2
    block_log2 = max(run["block_log2"], 4)
    half = 1 << (block_log2 - 1)
    block_end = np.zeros(total, bool)
    high = np.zeros(total, bool)
    quiet = np.zeros(total, bool)
    taken = 0
    peak = 0
    total_power = 0
    for n in range(total):
        if n in commit_input:
            taken, peak, total_power = 0, 0, 0
        if not (counted[n] and live[n]):
            continue
        peak = max(peak, int(power[0][n]), int(power[1][n]))
        total_power += int(power[0][n]) + int(power[1][n])
        taken += 1
        if taken == half:
            block_end[n] = True
            high[n] = peak > high_threshold[n]
            quiet[n] = total_power < low_threshold[n] * (1 << block_log2)
            taken, peak, total_power = 0, 0, 0
    hit = counted & live & (rec["overrange"] == 1)
    close = np.zeros(total, bool)
    close[1:] = (rec["window"][:-1] == 1) & (rec["window"][1:] == 0)
    return {"cycle": cycle, "counted": counted, "live": live, "hit": hit, "close": close,
            "block_end": block_end, "high": high, "quiet": quiet, "commit": commit_input,
            "trigger": live & (hit | (block_end & high)), "hold": run["latency"] + PORT_DELAY
            + half + DECISION_DELAY}


def replay(data, meas):
    """Code, events and overload bit as the control rules give them, per
    recorded cycle (index n + 8 for input n)."""
    run, rec = data["run"], data["rec"]
    total = len(rec["window"])
    expected = np.zeros(total, np.int64)
    status = np.zeros(total, np.int64)
    events = []
    code, quiet_count, due, overload = 0, 0, False, 0
    hold_until = -1 << 60
    continuous = 0
    quiet_needed = max(run["quiet_blocks"], 1)
    due_at = np.zeros(total, bool)
    for n in range(total - (DECISION_DELAY + 1)):
        decision = n + DECISION_DELAY
        if n in meas["commit"]:
            quiet_count, due, overload = 0, False, 0
            continuous = meas["commit"][n]
        elif meas["trigger"][n]:
            quiet_count, due = 0, False
            if decision >= hold_until:
                hold_until = decision + meas["hold"]
                if code < ATTEN_MAX:
                    code = min(code + run["attack_step"], ATTEN_MAX)
                    events.append((n, "attack"))
                else:
                    overload = 1
                    events.append((n, "overload"))
        else:
            if meas["block_end"][n]:
                quiet_count = quiet_count + 1 if meas["quiet"][n] else 0
                if quiet_count == quiet_needed:
                    quiet_count, due = 0, True
            due_at[n] = due
            if due and ((continuous and meas["block_end"][n])
                        or (not continuous and meas["close"][n])):
                due = False
                if code > 0:
                    code = max(code - run["release_step"], 0)
                    overload = 0
                    events.append((n, "release"))
                else:
                    events.append((n, "dropped"))
        expected[n + DECISION_DELAY + 1] = code
        status[n + DECISION_DELAY + 1] = overload
    return expected, status, events, due_at


def continuous_at(data, n):
    mode = 0
    for at, continuous, _, _ in data["run"]["commits"]:
        if n >= at - 6 - data["rec"]["first"]:
            mode = continuous
    return mode


def check_rules(data, meas, report):
    """Every change of the recorded code against the attack and release rules,
    then the replay of the rules against the whole record."""
    run, rec = data["run"], data["rec"]
    atten = rec["atten"]
    expected, status, events, due_at = replay(data, meas)
    counts = {"overrange attacks": 0, "high-peak attacks": 0, "TDD releases": 0,
              "continuous releases": 0}
    faults = []

    def fault(n, text):
        faults.append(f"cycle {n + rec['first']}: {text}")

    changes = np.flatnonzero(atten[1:] != atten[:-1]) + 1
    overloads = [int(n) for n in np.flatnonzero(rec["overload"])]
    for n in changes:
        old, new = int(atten[n - 1]), int(atten[n])
        cause = n - DECISION_DELAY - 1
        if new > old:
            if new != min(old + run["attack_step"], ATTEN_MAX):
                fault(n, f"attack from {old} to {new}, step {run['attack_step']}")
            if not meas["counted"][cause]:
                fault(n, "attack from an input cycle outside the receive window")
            elif not meas["trigger"][cause]:
                fault(n, "attack without an overrange or a high block in its input cycle")
            elif meas["hit"][cause]:
                counts["overrange attacks"] += 1
            else:
                counts["high-peak attacks"] += 1
        else:
            if new != max(old - run["release_step"], 0):
                fault(n, f"release from {old} to {new}, step {run['release_step']}")
            if continuous_at(data, cause):
                if not meas["block_end"][cause]:
                    fault(n, "release in continuous reception away from a block end")
                counts["continuous releases"] += 1
            else:
                if not meas["close"][cause]:
                    fault(n, "release in TDD operation away from a window close")
                counts["TDD releases"] += 1
            if not due_at[cause]:
                fault(n, f"release without {max(run['quiet_blocks'], 1)} quiet blocks since "
                      f"the last trigger or loud block")
    for n in overloads:
        if atten[n] != ATTEN_MAX or atten[n - 1] != ATTEN_MAX:
            fault(n, "overload event below code 63")
        elif not meas["trigger"][n - DECISION_DELAY - 1]:
            fault(n, "overload without an overrange or a high block in its input cycle")

    # Attacks and overloads are both attack decisions, and each starts a hold-off
    decisions = sorted(set(int(n) for n in changes if atten[n] > atten[n - 1]) | set(overloads))
    gaps = np.diff(decisions)
    for n, gap in zip(decisions[1:], gaps):
        if gap < meas["hold"]:
            fault(n, f"attack decision {gap} cycles after the last, hold-off {meas['hold']}")
    margin = int(gaps.min()) - meas["hold"] if len(gaps) else None
    mismatch = np.flatnonzero(atten != expected)
    if len(mismatch):
        n = int(mismatch[0])
        fault(n, f"code {atten[n]}, the rules give {expected[n]} ({len(mismatch)} cycles differ)")
    mismatch = np.flatnonzero(rec["overload_status"] != status)
    if len(mismatch):
        n = int(mismatch[0])
        fault(n, f"overload bit {rec['overload_status'][n]}, the rules give {status[n]}")
    for kind, column in (("attack", "attack"), ("release", "release"), ("overload", "overload")):
        wanted = np.zeros(len(atten), np.int64)
        for n, what in events:
            if what == kind:
                wanted[n + DECISION_DELAY + 1] = 1
        if np.any(wanted != rec[column]):
            n = int(np.flatnonzero(wanted != rec[column])[0])
            fault(n, f"{kind} event {rec[column][n]}, the rules give {wanted[n]}")

    outside = int(np.sum((rec["overrange"] == 1) & ~meas["counted"] & (meas["cycle"] >= 0)))
    counts["overloads"] = len(overloads)
    counts["dropped releases at code 0"] = sum(1 for _, what in events if what == "dropped")
    counts["overrange cycles outside the window"] = outside
    report["rule counts"] = counts
    report["hold-off margin"] = margin
    for name in ("overrange attacks", "high-peak attacks", "TDD releases", "continuous releases",
                 "overrange cycles outside the window", "overloads"):
        if counts[name] == 0:
            faults.append(f"the run has no {name}, so their rule was not checked")
    return faults


# Analog path

def check_adc(data):
    """The recorded ADC pairs against the stimulus attenuated by the recorded
    code of analog latency plus one cycles before."""
    run, rec, plan = data["run"], data["rec"], data["plan"]
    stimulus = plan["stimulus"]
    first = rec["first"]
    total = len(rec["window"])
    cycles = len(stimulus)
    code = np.zeros(total, np.int64)
    delay = run["latency"] + 1
    code[delay:] = rec["atten"][:-delay]
    faults = []
    begin = -first
    span = slice(begin, begin + cycles)
    gain = 10.0 ** (-code[span] / 40.0) / STIMULUS_SCALE
    clipped = np.zeros(cycles, bool)
    for column, name in enumerate(("i0", "q0", "i1", "q1")):
        scaled = stimulus[:, column] * gain
        value = np.floor(scaled + 0.5)
        clipped |= (value > 32767) | (value < -32768)
        value = np.clip(value, -32768, 32767)
        tie = np.abs(scaled - np.floor(scaled) - 0.5) < 1e-9
        wrong = (value != rec[name][span]) & ~tie
        if np.any(wrong):
            n = int(np.flatnonzero(wrong)[0])
            faults.append(f"cycle {n}: ADC {name} {rec[name][span][n]}, the attenuator gives "
                          f"{int(value[n])}")
    if np.any(clipped != (rec["overrange"][span] == 1)):
        n = int(np.flatnonzero(clipped != (rec["overrange"][span] == 1))[0])
        faults.append(f"cycle {n}: adc_overrange {rec['overrange'][span][n]}, "
                      f"clip {int(clipped[n])}")
    if np.any(rec["window"][span] != stimulus[:, 4] & 1):
        faults.append("the recorded window differs from the stimulus")
    return faults


# Beats

def reference_cycles(data, carrier, count):
    """Path cycle of the newest input of each sample of a carrier, from the
    schedule of the downconverter, for a run started at the first switch
    point (cycle 0)."""
    rate = int(data["plan"]["rates"][carrier])
    slots = REFERENCE_SLOTS[rate][carrier]
    per_round = len(slots)
    start = 0
    first_slot = (start + START_CYCLE + DDC_DELAY) % 12
    offsets = sorted((s - first_slot) % 12 for s in slots)
    rounds = np.arange(count) // per_round
    return start + rounds * 12 + np.array(offsets)[np.arange(count) % per_round]


def check_beats(data):
    rec = data["rec"]
    faults = []
    frame_starts = np.flatnonzero(rec["frame_start"] == 1) + rec["first"]
    for c in range(4):
        beats = rec["beats"][c]
        reference = reference_cycles(data, c, len(beats))
        inside = reference - rec["first"] < len(rec["window"])
        flags = rec["window"][reference[inside] - rec["first"]]
        wrong = np.flatnonzero((beats[inside, 3] & 1) != flags)
        if len(wrong):
            faults.append(f"carrier {c}: beat {wrong[0]} has window flag {beats[wrong[0], 3] & 1}, "
                          f"its input cycle {reference[wrong[0]]} has {flags[wrong[0]]}")
        previous = np.concatenate([[-1 << 40], reference[:-1]])
        marked = (np.searchsorted(frame_starts, reference, side="right")
                  > np.searchsorted(frame_starts, previous, side="right"))
        wrong = np.flatnonzero(((beats[:, 3] >> 1) & 1) != marked)
        if len(wrong):
            faults.append(f"carrier {c}: beat {wrong[0]} has frame-start flag "
                          f"{(beats[wrong[0], 3] >> 1) & 1}, expected {int(marked[wrong[0]])}")
        needed = np.sum(reference < len(data["plan"]["stimulus"]))
        if len(beats) < needed:
            faults.append(f"carrier {c}: {len(beats)} beats, {needed} samples were due")
    return faults


def clean_inputs(data):
    """Cumulative count of input cycles that are outside the window or
    clipped, for span tests."""
    rec = data["rec"]
    bad = (rec["window"] == 0) | (rec["overrange"] == 1)
    return np.concatenate([[0], np.cumsum(bad)])


def span_clean(data, bad_sum, first_cycle, last_cycle):
    base = data["rec"]["first"]
    low = np.clip(first_cycle - base, 0, len(bad_sum) - 1)
    high = np.clip(last_cycle - base + 1, 0, len(bad_sum) - 1)
    return (bad_sum[high] - bad_sum[low] == 0) & (first_cycle - base >= 0)


def carrier_figures(data, carrier):
    """EVM over the symbols whose every input lies inside a window and
    unclipped, and the level of short blocks on both sides of every code
    change at the ADC."""
    rec, plan, run = data["rec"], data["plan"], data["run"]
    beats = rec["beats"][carrier]
    rate = int(plan["rates"][carrier])
    factor = rx.decimation(rate)
    symbols = plan[f"symbols{carrier}"]
    y = (beats[:, 1] + 1j * beats[:, 2]) / FULL_SCALE
    reference = reference_cycles(data, carrier, len(y))
    bad_sum = clean_inputs(data)
    span = SPAN_CYCLES[rate]
    good = span_clean(data, bad_sum, reference - span, reference)

    lag = rx.find_lag(y * good, symbols, factor)
    length = rx.FFT_SIZE + rx.CYCLIC_PREFIX
    received, sent, used = [], [], []
    whole = 0
    for s, row in enumerate(symbols):
        start = lag + s * length + rx.CYCLIC_PREFIX // 2
        if start < 0 or start + rx.FFT_SIZE > len(y):
            continue
        whole += 1
        if not np.all(good[start:start + rx.FFT_SIZE]):
            continue
        spectrum = np.fft.fft(y[start:start + rx.FFT_SIZE]) / rx.FFT_SIZE * np.sqrt(len(row))
        received.append(spectrum[rx.active_bins() % rx.FFT_SIZE])
        sent.append(row)
        used.append(s)
    if len(received) < MIN_SYMBOLS:
        return None, None, f"only {len(received)} clean symbols"
    received, sent = np.array(received), np.array(sent)
    channel = (received * np.conj(sent)).sum(0) / (np.abs(sent) ** 2).sum(0)
    expected = sent * channel
    error = received - expected
    evm = 100 * np.sqrt((np.abs(error) ** 2).sum() / (np.abs(expected) ** 2).sum())

    # Reference waveform through the measured channel. It matches the output
    # only inside the FFT windows, because its prefixes are cut from bodies
    # that the channel estimate has shifted by half a prefix, and the last
    # samples of each body carry the next symbol's taper.
    model = rx.ofdm(symbols * channel, 1)
    position = np.arange(len(y)) - lag - rx.CYCLIC_PREFIX // 2
    index = position + rx.CYCLIC_PREFIX
    inner = position % length
    usable = (good & (position >= 0) & (inner >= rx.TAPER)
              & (inner < rx.FFT_SIZE - 2 * rx.TAPER) & (index < len(model)))
    wave = np.zeros(len(y), complex)
    wave[usable] = model[index[usable]]

    changes = np.flatnonzero(rec["atten"][1:] != rec["atten"][:-1]) + 1 + rec["first"]
    steps = changes + run["latency"] + 1
    steps = steps[steps < len(plan["stimulus"])]
    edges = np.concatenate([[0], steps, [1 << 40]])
    worst, spanning, measured = 0.0, 0, 0

    def level(mask):
        r = wave[mask]
        return np.vdot(r, y[mask]) / np.vdot(r, r).real

    for n, at in enumerate(steps):
        before = np.flatnonzero(usable & (reference < at) & (reference >= edges[n]))
        after = np.flatnonzero(usable & (reference >= at) & (reference < edges[n + 2]))
        before, after = before[-LEVEL_BLOCK:], after[:LEVEL_BLOCK]
        wide = False
        if len(before) < LEVEL_MIN:
            before = np.flatnonzero(usable & (reference < at))[-LEVEL_BLOCK:]
            wide = True
        if len(after) < LEVEL_MIN:
            after = np.flatnonzero(usable & (reference >= at))[:LEVEL_BLOCK]
            wide = True
        if len(before) < LEVEL_MIN or len(after) < LEVEL_MIN:
            continue
        mask_before = np.zeros(len(y), bool)
        mask_before[before] = True
        mask_after = np.zeros(len(y), bool)
        mask_after[after] = True
        step = 20 * np.log10(np.abs(level(mask_after) / level(mask_before)))
        worst = max(worst, abs(step))
        measured += 1
        spanning += wide
    return evm, (worst, measured, spanning, len(steps), len(used), whole), None


def evaluate(data, only=None):
    """The checks of the recording, all or the one named. Returns the report
    and, per check, its list of faults."""
    report = {}
    results = {}
    if only in (None, "analog path"):
        results["analog path"] = check_adc(data)
    if only in (None, "gain control rules"):
        results["gain control rules"] = check_rules(data, measurement(data), report)
    if only in (None, "beat flags"):
        results["beat flags"] = check_beats(data)
    if only not in (None, "EVM", "level across steps"):
        return report, results
    figures = []
    evm_faults, level_faults = [], []
    for c in range(4):
        evm, level, problem = carrier_figures(data, c)
        if problem:
            evm_faults.append(f"carrier {c}: {problem}")
            continue
        figures.append((c, evm, level))
        if evm > TARGET_EVM_PERCENT:
            evm_faults.append(f"carrier {c}: EVM {evm:.3f} %")
        if level[1] < level[3]:
            level_faults.append(f"carrier {c}: {level[3] - level[1]} steps without a clean "
                                f"block on one side")
        if level[0] > TARGET_STEP_DB:
            level_faults.append(f"carrier {c}: level moves {level[0]:.3f} dB across a step")
    results["EVM"] = evm_faults
    results["level across steps"] = level_faults
    run = data["run"]
    stream = []
    if run.get("drops", 0) or run.get("saturations", 0):
        stream.append(f"{run['drops']} drops, {run['saturations']} saturations")
    if min(run.get("stalls", [0])) == 0:
        stream.append("a carrier never met backpressure")
    results["streams"] = stream
    report["figures"] = figures
    return report, results


def print_report(data, report, results):
    run = data["run"]
    print(f"blocks of 2^{run['block_log2']}, analog latency {run['latency']}, attack step "
          f"{run['attack_step']}, release step {run['release_step']} after {run['quiet_blocks']} "
          f"quiet blocks")
    print(f"{'figure':<44}{'measured':>10}   target")
    for c, evm, (worst, measured, spanning, steps, symbols, whole) in report["figures"]:
        print(f"{f'EVM carrier {c} ({symbols} of {whole} symbols)':<44}{evm:>9.3f} %   "
              f"<= {TARGET_EVM_PERCENT}")
        print(f"{f'level across steps, carrier {c}':<44}{worst:>9.3f} dB  <= {TARGET_STEP_DB} "
              f"({measured} of {steps} steps, {spanning} across neighbours)")
    for name, value in report.get("rule counts", {}).items():
        print(f"{name:<44}{value:>9}")
    if report.get("hold-off margin") is not None:
        print(f"{'closest attacks beyond the hold-off':<44}{report['hold-off margin']:>9} cycles")
    if "stalls" in run:
        print(f"{'stalled beats per carrier':<44}{' '.join(str(s) for s in run['stalls']):>9}")
    good = True
    for name, faults in results.items():
        for text in faults[:10]:
            print(f"{name}: {text}")
        if len(faults) > 10:
            print(f"{name}: {len(faults) - 10} more")
        good &= not faults
    return good


def measure(folder):
    data = load(folder)
    report, results = evaluate(data)
    return print_report(data, report, results)


# Faults put into the recording, each of which must fail its check

def copy_data(data):
    rec = {name: (value.copy() if isinstance(value, np.ndarray) else value)
           for name, value in data["rec"].items()}
    rec["beats"] = {c: b.copy() for c, b in data["rec"]["beats"].items()}
    return {"run": dict(data["run"]), "plan": data["plan"], "rec": rec}


def changes_of(rec, sign):
    atten = rec["atten"]
    n = np.flatnonzero(atten[1:] != atten[:-1]) + 1
    return [int(k) for k in n if np.sign(atten[k] - atten[k - 1]) == sign]


def shift_code(rec, n, delta):
    """Moves the code from record index n up to the next change by delta."""
    atten = rec["atten"]
    following = np.flatnonzero(atten[n + 1:] != atten[n:-1])
    end = n + 1 + int(following[0]) if len(following) else len(atten)
    atten[n:end] += delta


def faults(folder):
    data = load(folder)
    meas = measurement(data)
    rec = data["rec"]
    attacks = changes_of(rec, 1)
    releases = changes_of(rec, -1)
    cases = []

    def case(name, check, change):
        altered = copy_data(data)
        change(altered["rec"])
        cases.append((name, check, altered))

    case("attack one code too far", "gain control rules",
         lambda r: shift_code(r, attacks[0], 1))
    case("release one cycle late", "gain control rules",
         lambda r: r["atten"].__setitem__(releases[0], r["atten"][releases[0] - 1]))
    case("release one cycle early", "gain control rules",
         lambda r: r["atten"].__setitem__(releases[-1] - 1, r["atten"][releases[-1]]))
    case("last release missing", "gain control rules",
         lambda r: shift_code(r, releases[-1],
                              r["atten"][releases[-1] - 1] - r["atten"][releases[-1]]))

    def early_attack(r):
        for n in attacks:
            inputs = np.flatnonzero(meas["trigger"][n - DECISION_DELAY:n + meas["hold"] - 40])
            if len(inputs) and r["atten"][n] < ATTEN_MAX:
                at = n + 1 + int(inputs[0])
                shift_code(r, at, min(r["atten"][at] + data["run"]["attack_step"], ATTEN_MAX)
                           - r["atten"][at])
                return
    case("attack on a trigger inside the hold-off", "gain control rules", early_attack)

    def early_release(r):
        closes = np.flatnonzero(meas["close"])
        for n in releases:
            before = closes[closes < n - DECISION_DELAY - 1]
            if len(before):
                r["atten"][int(before[-1]) + DECISION_DELAY + 1:n] = r["atten"][n]
                return
    case("release one close before its quiet blocks", "gain control rules", early_release)

    def missing_overload(r):
        n = int(np.flatnonzero(r["overload"])[0])
        r["overload"][n] = 0
    case("overload event missing", "gain control rules", missing_overload)

    def leakage_attack(r):
        outside = np.flatnonzero((r["overrange"] == 1) & ~meas["counted"] & (meas["cycle"] >= 0))
        n = int(outside[len(outside) // 2]) + DECISION_DELAY + 1
        r["atten"][n:] = np.minimum(r["atten"][n:] + data["run"]["attack_step"], ATTEN_MAX)
    case("attack from transmit leakage", "gain control rules", leakage_attack)

    def level_step(r):
        steps = np.flatnonzero(r["atten"][1:] != r["atten"][:-1]) + 1
        at = int(steps[len(steps) // 2]) + r["first"] + data["run"]["latency"] + 1
        for c in range(4):
            reference = reference_cycles(data, c, len(r["beats"][c]))
            later = reference >= at
            r["beats"][c][later, 1:3] = np.round(r["beats"][c][later, 1:3] * 10 ** (0.3 / 20))
    case("compensation 0.3 dB off after a step", "level across steps", level_step)

    def noisy(r):
        generator = np.random.default_rng(1)
        for c in range(4):
            b = r["beats"][c]
            scale = np.sqrt(np.mean(b[:, 1:3].astype(float) ** 2))
            noise = generator.standard_normal((len(b), 2)) * 0.02 * scale
            b[:, 1:3] += np.round(noise).astype(np.int64)
    case("2 % noise on every beat", "EVM", noisy)

    def window_flag(r):
        b = r["beats"][0]
        b[len(b) // 2, 3] ^= 1
    case("a window flag flipped", "beat flags", window_flag)

    def adc_delay(r):
        r["atten"][1:] = r["atten"][:-1].copy()
    case("analog latency one cycle longer in the bench", "analog path", adc_delay)

    missed = 0
    for name, check, altered in cases:
        _, results = evaluate(altered, check)
        caught = bool(results[check])
        missed += not caught
        print(f"{name:<48} {'caught' if caught else 'MISSED'}"
              f"{': ' + results[check][0] if caught else ''}")
    print(f"{len(cases) - missed} of {len(cases)} faults caught")
    return missed == 0


def main():
    checks = {"measure": lambda args: measure(args.folder),
              "faults": lambda args: faults(args.folder)}
    return rx.command_line(__doc__, "build/rx_numpy_agc", generate, checks,
                           "gain control figures", (OSError, ValueError, KeyError, IndexError))


if __name__ == "__main__":
    sys.exit(main())
