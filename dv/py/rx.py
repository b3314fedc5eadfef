#!/usr/bin/env python3
"""Receive chain stimulus and measurement (carrier EVM, alias rejection, level across a step)."""

import argparse
import sys
from pathlib import Path

import numpy as np

COMPOSITE_RATE = 737.28e6
CYCLE_RATE = COMPOSITE_RATE / 2
FULL_SCALE = 32768
# Rate codes as in dr_rate_e
RATES = {0: 122.88e6, 1: 61.44e6, 2: 30.72e6}

# OFDM of every carrier, scaled to its rate
FFT_SIZE = 256
HALF_ACTIVE = 75
CYCLIC_PREFIX = 32
TAPER = 8
CARRIER_DBFS = -32.0
BLOCKER_DBC = 20.0
BLOCKER_BANDWIDTH = 4e6
SETTLE_SAMPLES = 96
EVM_CYCLES = 44000

# Carrier centres sit on a 360 kHz grid and tones on a 120 kHz grid, so every
# tone runs a whole number of periods in a 1,024-sample record at each rate
NCO_GRID_LOG2 = 21
TONE_GRID = 120e3
RECORD = 1024
TONE_DBFS = -30.0
TONE_SETTLE = 160

# Manual attenuator codes of the step run and the fraction of the run at
# which each is committed
STEP_CODES = (0, 12, 5)
STEP_AT = (0.0, 0.4, 0.7)

TARGET_EVM_PERCENT = 1.0
TARGET_ALIAS_DB = 60.0
TARGET_STEP_DB = 0.1

# Filter prototypes of the upconverter, used here in floating point only for
# the measurement's own check
HALFBAND_HALF = (-13, 38, -89, 179, -327, 557, -904, 1423, -2227, 3601, -6597, 20739)
X3_HALF = (33, 234, 567, 454, -925, -3158, -3447, 1838, 13116, 25226, 30492)


def decimation(rate_code):
    return int(round(COMPOSITE_RATE / RATES[rate_code]))


def nco_step(frequency):
    return int(round(frequency / COMPOSITE_RATE * 2**32)) % 2**32


def nco_frequency(step):
    signed = step - 2**32 if step >= 2**31 else step
    return signed * COMPOSITE_RATE / 2**32


# Carrier plan

def draw_plan(rng):
    """Four carriers with every rate present, placed so that each carrier and
    the blocker sit in the stopband of every other carrier's filters, with the
    blocker beside one carrier."""
    for _ in range(10000):
        rates = [0, 1, 2, int(rng.integers(0, 3))]
        rng.shuffle(rates)
        grid = COMPOSITE_RATE / 2**32 * 2**NCO_GRID_LOG2
        slots = int(COMPOSITE_RATE / grid)
        centres = []
        for rate in rates:
            step = (int(rng.integers(0, slots)) << NCO_GRID_LOG2) % 2**32
            centres.append(nco_frequency(step))
        widths = [RATES[r] for r in rates]
        if any(abs(f) + 0.5 * w > COMPOSITE_RATE / 2 - 4e6 for f, w in zip(centres, widths)):
            continue
        clear = all(abs(centres[a] - centres[b]) >= 0.65 * max(widths[a], widths[b])
                    + 0.35 * min(widths[a], widths[b]) + 4e6
                    for a in range(4) for b in range(a + 1, 4))
        if not clear:
            continue
        neighbour = int(rng.integers(0, 4))
        side = 1 if rng.random() < 0.5 else -1
        gap = 0.65 * widths[neighbour] + BLOCKER_BANDWIDTH / 2 + rng.uniform(2e6, 12e6)
        blocker = centres[neighbour] + side * gap
        if abs(blocker) > COMPOSITE_RATE / 2 - 10e6:
            continue
        if any(abs(blocker - f) < 0.65 * w + BLOCKER_BANDWIDTH / 2 + 1e6
               for f, w in zip(centres, widths)):
            continue
        gains = [int(g) for g in rng.integers(0x3000, 0x7000, 4)]
        return {"rates": rates, "steps": [nco_step(f) for f in centres], "gains": gains,
                "blocker": blocker}
    raise ValueError("no carrier plan found")


def describe(plan):
    for c, (rate, step) in enumerate(zip(plan["rates"], plan["steps"])):
        print(f"carrier {c}: {RATES[rate] / 1e6:.2f} MS/s at {nco_frequency(step) / 1e6:+.2f} MHz, "
              f"gain 0x{plan['gains'][c]:04x}")
    print(f"blocker: {BLOCKER_BANDWIDTH / 1e6:.0f} MHz wide at {plan['blocker'] / 1e6:+.2f} MHz, "
          f"{BLOCKER_DBC:.0f} dB above a carrier")


# Signals in floating point at the composite rate, full scale 1

def qam64(rng, count):
    levels = np.arange(-7, 8, 2)
    return (rng.choice(levels, count) + 1j * rng.choice(levels, count)) / np.sqrt(42.0)


def active_bins():
    return np.concatenate([np.arange(-HALF_ACTIVE, 0), np.arange(1, HALF_ACTIVE + 1)])


def ofdm(symbols, factor):
    """OFDM at `factor` times the carrier rate, made by a wide inverse FFT so
    that it has no images, with raised-cosine tapers overlapping between
    symbols to keep the edges out of the neighbouring carriers."""
    size = FFT_SIZE * factor
    prefix = CYCLIC_PREFIX * factor
    taper = TAPER * factor
    length = size + prefix
    ramp = 0.5 - 0.5 * np.cos(np.pi * (np.arange(taper) + 0.5) / taper)
    out = np.zeros(len(symbols) * length + 2 * taper, complex)
    for s, row in enumerate(symbols):
        spectrum = np.zeros(size, complex)
        spectrum[active_bins() % size] = row
        body = np.fft.ifft(spectrum) * size / np.sqrt(len(row))
        block = np.concatenate([body[-prefix - taper:], body, body[:taper]])
        block[:taper] *= ramp
        block[-taper:] *= ramp[::-1]
        start = s * length
        out[start:start + len(block)] += block
    return out[taper:taper + len(symbols) * length]


def blocker_signal(rng, count, frequency):
    """A frequency-modulated blocker, whose constant envelope leaves the
    ADC headroom that a noise-like blocker 20 dB up would take."""
    noise = rng.standard_normal(count)
    spectrum = np.fft.fft(noise)
    offsets = np.fft.fftfreq(count, 1 / COMPOSITE_RATE)
    spectrum[np.abs(offsets) > BLOCKER_BANDWIDTH / 4] = 0
    deviation = np.real(np.fft.ifft(spectrum))
    deviation *= BLOCKER_BANDWIDTH / 4 / np.sqrt(np.mean(deviation**2))
    phase = 2 * np.pi * np.cumsum(frequency + deviation) / COMPOSITE_RATE
    return np.exp(1j * phase)


def symbol_count(rate_code, cycles):
    samples = cycles * 2 // decimation(rate_code)
    return samples // (FFT_SIZE + CYCLIC_PREFIX)


def carriers_composite(plan, seed, cycles):
    rng = np.random.default_rng(seed)
    count = 2 * cycles
    total = np.zeros(count, complex)
    symbols = []
    level = 10 ** (CARRIER_DBFS / 20)
    n = np.arange(count)
    for rate, step in zip(plan["rates"], plan["steps"]):
        rows = qam64(rng, symbol_count(rate, cycles) * 2 * HALF_ACTIVE).reshape(-1, 2 * HALF_ACTIVE)
        symbols.append(rows)
        baseband = ofdm(rows, decimation(rate))
        baseband = np.concatenate([baseband, np.zeros(max(0, count - len(baseband)))])[:count]
        total += level * baseband * np.exp(2j * np.pi * nco_frequency(step) / COMPOSITE_RATE * n)
    total += level * 10 ** (BLOCKER_DBC / 20) * blocker_signal(rng, count, plan["blocker"])
    return total, symbols


def tone_plan(plan, carrier, rng):
    """One tone in every alias band of a carrier and a pilot in its own band,
    each on an output bin of its own inside the occupied band."""
    rate = plan["rates"][carrier]
    width = RATES[rate]
    factor = decimation(rate)
    bin_width = width / RECORD
    stride = int(round(TONE_GRID / bin_width))
    usable = np.arange(stride, int(HALF_ACTIVE / FFT_SIZE * RECORD), stride)
    choices = rng.permutation(np.concatenate([usable, -usable]))[:factor]
    centre = nco_frequency(plan["steps"][carrier])
    tones = []
    for band in range(factor):
        frequency = centre + band * width + choices[band] * bin_width
        frequency = (frequency + COMPOSITE_RATE / 2) % COMPOSITE_RATE - COMPOSITE_RATE / 2
        tones.append({"band": band, "bin": int(choices[band]), "frequency": frequency})
    return tones


def tones_composite(tones, rng, cycles):
    n = np.arange(2 * cycles)
    amplitude = 10 ** (TONE_DBFS / 20)
    for _ in range(100):
        phases = rng.uniform(0, 2 * np.pi, len(tones))
        total = sum(amplitude * np.exp(1j * (2 * np.pi * t["frequency"] / COMPOSITE_RATE * n + p))
                    for t, p in zip(tones, phases))
        if max(np.abs(total.real).max(), np.abs(total.imag).max()) < 0.9:
            return total
    raise ValueError("no tone phases below full scale")


def tone_cycles(plan, carrier):
    return (TONE_SETTLE + RECORD + 64) * decimation(plan["rates"][carrier]) // 2 + 400


# Files

def quantize(x):
    i = np.clip(np.round(x.real * FULL_SCALE), -32768, 32767).astype(np.int64)
    q = np.clip(np.round(x.imag * FULL_SCALE), -32768, 32767).astype(np.int64)
    return i, q


def write_stimulus(path, plan, x, switches):
    """Settings as "name values" lines, then one line of two ADC samples per
    cycle (I and Q of lane 0, then of lane 1). The codes are those of the ADC
    with the attenuator at 0 dB."""
    i, q = quantize(x)
    cycles = len(x) // 2
    lines = [f"cycles {cycles}"]
    for c in range(4):
        lines.append(f"carrier {c} 1 {plan['rates'][c]} {plan['gains'][c]} {plan['steps'][c]}")
    for cycle, code in switches:
        lines.append(f"switch {cycle} {code}")
    lines.append("data")
    table = np.stack([i[0::2], q[0::2], i[1::2], q[1::2]], axis=1)
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
        np.savetxt(handle, table, fmt="%d")


def read_output(path):
    """Beats of every carrier and the cycles at which the ADC model took
    each attenuator code."""
    beats = {c: [] for c in range(4)}
    attenuation = []
    for line in Path(path).read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] == "beat":
            carrier, cycle, i, q, user = (int(w) for w in words[1:6])
            beats[carrier].append((cycle, i, q, user))
        elif words[0] == "atten":
            attenuation.append((int(words[1]), int(words[2])))
    tables = {c: np.array(b, dtype=np.int64).reshape(-1, 4) for c, b in beats.items()}
    return tables, attenuation


def generate(folder, seed):
    folder.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(seed)
    plan = draw_plan(rng)
    describe(plan)
    x, symbols = carriers_composite(plan, seed, EVM_CYCLES)
    switches = [(int(at * EVM_CYCLES), code) for at, code in zip(STEP_AT, STEP_CODES)]
    peak = max(np.abs(x.real).max(), np.abs(x.imag).max())
    if peak >= 0.9:
        raise ValueError(f"carrier run peaks at {peak:.2f} of full scale")
    write_stimulus(folder / "rx_carriers.txt", plan, x, switches)
    print(f"carrier run: {EVM_CYCLES} cycles, peak {20 * np.log10(peak):.1f} dBFS, "
          f"codes {list(STEP_CODES)}")
    arrays = {f"symbols{c}": s for c, s in enumerate(symbols)}
    for c in range(4):
        tones = tone_plan(plan, c, rng)
        cycles = tone_cycles(plan, c)
        write_stimulus(folder / f"rx_tones{c}.txt", plan, tones_composite(tones, rng, cycles),
                       [(0, 0)])
        arrays[f"tone_bins{c}"] = np.array([t["bin"] for t in tones])
    np.savez(folder / "rx_plan.npz", rates=plan["rates"], steps=plan["steps"],
             gains=plan["gains"], blocker=plan["blocker"], seed=seed, **arrays)
    print(f"wrote the carrier run and four tone runs to {folder}")


# Measurement

def demodulate(y, symbols, lag):
    """FFT of every whole symbol found in y, with the window starting half a
    prefix early. Returns the received and the sent values of those symbols."""
    length = FFT_SIZE + CYCLIC_PREFIX
    received = []
    sent = []
    for s, row in enumerate(symbols):
        start = lag + s * length + CYCLIC_PREFIX // 2
        if start < SETTLE_SAMPLES or start + FFT_SIZE > len(y):
            continue
        spectrum = np.fft.fft(y[start:start + FFT_SIZE]) / FFT_SIZE * np.sqrt(len(row))
        received.append(spectrum[active_bins() % FFT_SIZE])
        sent.append(row)
    return np.array(received), np.array(sent)


def find_lag(y, symbols, factor):
    reference = ofdm(symbols, 1)
    size = 1 << int(np.ceil(np.log2(len(y) + len(reference))))
    correlation = np.fft.ifft(np.fft.fft(y, size) * np.conj(np.fft.fft(reference, size)))
    lag = int(np.argmax(np.abs(correlation[:len(y)])))
    return lag


def measure_carrier(y, symbols, factor):
    """EVM after a per-subcarrier equalizer averaged over every symbol, and
    the level of each symbol against that equalizer in dB."""
    lag = find_lag(y, symbols, factor)
    received, sent = demodulate(y, symbols, lag)
    if len(received) < 4:
        raise ValueError(f"only {len(received)} whole symbols in the output")
    channel = (received * np.conj(sent)).sum(0) / (np.abs(sent) ** 2).sum(0)
    expected = sent * channel
    error = received - expected
    evm = 100 * np.sqrt((np.abs(error) ** 2).sum() / (np.abs(expected) ** 2).sum())
    gains = (received * np.conj(expected)).sum(1) / (np.abs(expected) ** 2).sum(1)
    return evm, 20 * np.log10(np.abs(gains)), lag


def measure_tones(y, bins):
    """Alias levels in dB against the pilot, from a coherent record."""
    if len(y) < TONE_SETTLE + RECORD:
        raise ValueError(f"only {len(y)} samples in the tone run")
    record = y[TONE_SETTLE:TONE_SETTLE + RECORD]
    spectrum = np.abs(np.fft.fft(record)) / RECORD
    pilot = spectrum[bins[0] % RECORD]
    if pilot <= 0:
        raise ValueError("no pilot in the output")
    return [20 * np.log10(max(spectrum[b % RECORD], 1e-12) / pilot) for b in bins[1:]]


def complex_output(table):
    """Samples from the first beat with the frame-start flag on, because the
    beats before it carry what the carrier held before the first switch."""
    marked = np.flatnonzero(table[:, 3] & 2) if len(table) else []
    if len(marked) == 0:
        return np.zeros(0, complex), np.zeros(0, np.int64), np.zeros(0, np.int64)
    table = table[marked[0]:]
    return (table[:, 1] + 1j * table[:, 2]) / FULL_SCALE, table[:, 0], table[:, 3]


def report(outputs, plan):
    """Prints every figure and returns whether all met their targets.
    outputs maps "carriers" and "tones<c>" to (beats per carrier, codes)."""
    met = True
    tables, codes = outputs["carriers"]
    print(f"{'figure':<34}{'measured':>10}   target")
    for c in range(4):
        factor = decimation(int(plan["rates"][c]))
        y, cycles, user = complex_output(tables[c])
        if len(y) == 0:
            print(f"carrier {c}: no output beat with the frame-start flag")
            met = False
            continue
        evm, levels, lag = measure_carrier(y, plan[f"symbols{c}"], factor)
        ok = evm <= TARGET_EVM_PERCENT
        met &= ok
        print(f"{f'EVM carrier {c}':<34}{evm:>9.3f} %   <= {TARGET_EVM_PERCENT} "
              f"{'met' if ok else 'missed'}")
        spread = levels - np.median(levels)
        worst = float(np.abs(spread).max())
        ok = worst <= TARGET_STEP_DB and [code for _, code in codes] == list(STEP_CODES[1:])
        met &= ok
        print(f"{f'level across steps, carrier {c}':<34}{worst:>9.3f} dB  <= {TARGET_STEP_DB} "
              f"{'met' if ok else 'missed'} ({len(levels)} symbols)")
        gaps = np.unique(np.diff(cycles))
        if len(gaps) != 1 or not np.all(user & 1):
            print(f"  carrier {c}: beat spacings {gaps.tolist()} cycles, "
                  f"{int(np.sum((user & 1) == 0))} beats outside the window")
            met = False
    if [code for _, code in codes] != list(STEP_CODES[1:]):
        print(f"the ADC model took codes {[code for _, code in codes]} after 0, "
              f"{list(STEP_CODES[1:])} expected")
    for c in range(4):
        tables, _ = outputs[f"tones{c}"]
        y, _, _ = complex_output(tables[c])
        bins = plan[f"tone_bins{c}"]
        levels = measure_tones(y, bins)
        worst = -max(levels)
        ok = worst >= TARGET_ALIAS_DB
        met &= ok
        print(f"{f'alias rejection carrier {c}':<34}{worst:>9.1f} dB  >= {TARGET_ALIAS_DB} "
              f"{'met' if ok else 'missed'} ({len(levels)} bands)")
    return met


def load_plan(folder):
    with np.load(folder / "rx_plan.npz") as data:
        return {name: data[name] for name in data.files}


def measure(folder):
    plan = load_plan(folder)
    outputs = {"carriers": read_output(folder / "rx_carriers_out.txt")}
    for c in range(4):
        outputs[f"tones{c}"] = read_output(folder / f"rx_tones{c}_out.txt")
    return report(outputs, plan)


# Floating-point chain for the measurement's own check

def float_ddc(x, step, rate, scale=1.0):
    halfband = np.zeros(47)
    halfband[0:24:2] = HALFBAND_HALF
    halfband[24::2] = HALFBAND_HALF[::-1]
    halfband[23] = 32768
    x3 = np.array(X3_HALF + X3_HALF[-2::-1], float)
    n = np.arange(len(x))
    y = x * np.exp(-2j * np.pi * nco_frequency(step) / COMPOSITE_RATE * n) * scale
    y = np.convolve(y, x3 / x3.sum())[:len(y)][::3]
    for _ in range({0: 1, 1: 2, 2: 3}[int(rate)]):
        y = np.convolve(y, halfband / halfband.sum())[:len(y)][::2]
    return y


def self_check(seed):
    """The measurement must pass the float chain, and must fail it when a
    compensation step is off by 0.3 dB or a filter lets aliases through."""
    rng = np.random.default_rng(seed)
    plan = draw_plan(rng)
    describe(plan)
    x, symbols = carriers_composite(plan, seed, EVM_CYCLES)
    arrays = dict(plan, **{f"symbols{c}": s for c, s in enumerate(symbols)})

    def outputs_of(signal, carriers, bad_step=False, bad_filter=False):
        i, q = quantize(signal)
        signal = (i + 1j * q) / FULL_SCALE
        tables = {}
        for c in carriers:
            rate = plan["rates"][c]
            if bad_step:
                gain = np.ones(len(signal))
                gain[len(signal) // 2:] = 10 ** (0.3 / 20)
                signal_c = signal * gain
            else:
                signal_c = signal
            if bad_filter:
                n = np.arange(len(signal_c))
                mixed = signal_c * np.exp(-2j * np.pi * nco_frequency(plan["steps"][c])
                                          / COMPOSITE_RATE * n)
                y = mixed[::decimation(rate)]
            else:
                y = float_ddc(signal_c, plan["steps"][c], rate)
            i, q = quantize(y)
            spacing = decimation(rate) // 2
            cycles = np.arange(len(y)) * spacing
            user = np.ones(len(y), np.int64)
            user[0] = 3
            tables[c] = np.stack([cycles, i, q, user], axis=1)
        return tables

    def tone_outputs(bad_filter=False):
        result = {}
        for c in range(4):
            tones = tone_plan(plan, c, rng)
            arrays[f"tone_bins{c}"] = np.array([t["bin"] for t in tones])
            signal = tones_composite(tones, rng, tone_cycles(plan, c))
            tables = outputs_of(signal, [c], bad_filter=bad_filter)
            empty = {k: np.zeros((0, 4), np.int64) for k in range(4)}
            result[f"tones{c}"] = ({**empty, **tables}, [])
        return result

    codes = [(0, code) for code in STEP_CODES[1:]]
    good = {"carriers": (outputs_of(x, range(4)), codes)}
    good.update(tone_outputs())
    print("float chain:")
    passed = report(good, arrays)
    stepped = {"carriers": (outputs_of(x, range(4), bad_step=True), codes)}
    stepped.update(tone_outputs())
    print("float chain with a 0.3 dB level step:")
    caught_step = not report(stepped, arrays)
    aliased = {"carriers": (outputs_of(x, range(4)), codes)}
    aliased.update(tone_outputs(bad_filter=True))
    print("float chain without decimation filters:")
    caught_alias = not report(aliased, arrays)
    good = passed and caught_step and caught_alias
    print("measurement self-check", "passed" if good else "FAILED")
    return good


def command_line(description, default_folder, generate_mode, checks, what, errors):
    """Run the mode the command line names and print PASS or FAIL."""
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("mode", choices=["generate", *checks])
    parser.add_argument("folder", type=Path, nargs="?", default=Path(default_folder))
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    try:
        if args.mode == "generate":
            generate_mode(args.folder, args.seed)
            return 0
        good = checks[args.mode](args)
    except errors as error:
        print(f"{what} could not be computed: {error}")
        good = False
    print("PASS" if good else "FAIL")
    return 0 if good else 1


def main():
    checks = {"measure": lambda args: measure(args.folder),
              "selfcheck": lambda args: self_check(args.seed)}
    return command_line(__doc__, "build/rx_numpy", generate, checks, "receive figures",
                        (OSError, ValueError, KeyError))


if __name__ == "__main__":
    sys.exit(main())
