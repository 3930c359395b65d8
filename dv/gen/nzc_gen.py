#!/usr/bin/env python3
import argparse
import json
import math
import os
import sys

import numpy as np

SAMPLE_RATE = 900e6
NCO_BITS = 32
FULL_SCALE = 32768.0
TUNER_FIR_RATE = SAMPLE_RATE / 4

BITS_PER_SYMBOL = {"bpsk": 1, "qpsk": 2, "oqpsk": 2, "8psk": 3}

LIMITS = {
    "uw_length": (32, 128),
    "payload_length": (1024, 65536),
    "pilot_length": (8, 64),
    "pilot_spacing": (256, 4096),
    "rolloff": (0.05, 0.35),
    "symbol_rate": (250e3, 50e6),
}


def gray_decode(value):
    out = value
    shift = value >> 1
    while shift:
        out ^= shift
        shift >>= 1
    return out


def constellation(modulation):
    # natural symbol index k sits at angle 2*pi*k/M, labels are gray coded
    if modulation == "bpsk":
        return np.array([1.0 + 0j, -1.0 + 0j])
    if modulation in ("qpsk", "oqpsk"):
        points = np.empty(4, dtype=complex)
        for label in range(4):
            b0 = (label >> 1) & 1
            b1 = label & 1
            points[label] = ((1 - 2 * b0) + 1j * (1 - 2 * b1)) / math.sqrt(2)
        return points
    if modulation == "8psk":
        points = np.empty(8, dtype=complex)
        for label in range(8):
            points[label] = np.exp(2j * np.pi * gray_decode(label) / 8)
        return points
    raise ValueError(f"unknown modulation {modulation}")


def bits_to_labels(bits, bits_per_symbol):
    bits = bits.reshape(-1, bits_per_symbol)
    weights = 1 << np.arange(bits_per_symbol - 1, -1, -1)
    return (bits * weights).sum(axis=1)


def pack_bits_hex(bits):
    pad = (-len(bits)) % 8
    packed = np.packbits(np.concatenate([bits, np.zeros(pad, dtype=np.uint8)]))
    return packed.tobytes().hex()


def rrc_pulse(t, beta):
    # t in symbol periods, unit energy per symbol period
    t = np.asarray(t, dtype=float)
    out = np.empty_like(t)
    at_zero = np.abs(t) < 1e-12
    at_edge = np.abs(np.abs(t) - 1.0 / (4.0 * beta)) < 1e-9
    rest = ~(at_zero | at_edge)
    x = t[rest]
    num = np.sin(np.pi * x * (1 - beta)) + 4 * beta * x * np.cos(np.pi * x * (1 + beta))
    den = np.pi * x * (1 - (4 * beta * x) ** 2)
    out[rest] = num / den
    out[at_zero] = 1 - beta + 4 * beta / np.pi
    edge = (beta / math.sqrt(2)) * (
        (1 + 2 / np.pi) * math.sin(np.pi / (4 * beta)) + (1 - 2 / np.pi) * math.cos(np.pi / (4 * beta))
    )
    out[at_edge] = edge
    return out


def nco_word(freq_hz):
    return int(round(freq_hz / SAMPLE_RATE * 2**NCO_BITS)) % 2**NCO_BITS


def nco_freq(word):
    signed = word - 2**NCO_BITS if word >= 2 ** (NCO_BITS - 1) else word
    return signed * SAMPLE_RATE / 2**NCO_BITS


def pick_halfbands(symbol_rate):
    # largest k with at least 2 samples per symbol at 225/2^k MSps
    k = int(math.floor(math.log2(TUNER_FIR_RATE / (2.0 * symbol_rate))))
    return max(1, min(8, k))


def check_range(name, value, carrier):
    low, high = LIMITS[name]
    if not (low <= value <= high):
        raise ValueError(f"carrier {carrier}: {name} {value} outside {low}..{high}")


class Carrier:
    def __init__(self, index, spec, rng, cycles):
        self.index = index
        self.spec = spec
        self.rng = rng
        self.modulation = spec.get("modulation", "qpsk").lower()
        if self.modulation not in BITS_PER_SYMBOL:
            raise ValueError(f"carrier {index}: unknown modulation {self.modulation}")
        self.bits_per_symbol = BITS_PER_SYMBOL[self.modulation]
        self.symbol_rate = float(spec["symbol_rate"])
        check_range("symbol_rate", self.symbol_rate, index)
        self.rolloff = float(spec.get("rolloff", 0.25))
        check_range("rolloff", self.rolloff, index)
        self.span = int(spec.get("span", 16 if self.rolloff < 0.15 else 10))

        if "nco_word" in spec:
            self.nco_word = int(spec["nco_word"]) % 2**NCO_BITS
        else:
            self.nco_word = nco_word(float(spec.get("frequency", 0.0)))
        self.centre = nco_freq(self.nco_word)
        if "offset" in spec:
            self.offset = float(spec["offset"])
        elif isinstance(spec.get("offset_fraction"), list):
            # drawn per seed, for trials over a range of offsets
            low, high = (float(v) for v in spec["offset_fraction"])
            self.offset = float(rng.uniform(low, high)) * self.symbol_rate
        else:
            self.offset = float(spec.get("offset_fraction", 0.0)) * self.symbol_rate
        self.ppm = float(spec.get("ppm", 0.0))
        self.symbol_period = 1.0 / (self.symbol_rate * (1.0 + self.ppm * 1e-6))
        self.hb_count = int(spec.get("hb_count", pick_halfbands(self.symbol_rate)))
        self.tuner_rate = TUNER_FIR_RATE / 2**self.hb_count
        self.samples_per_symbol = self.tuner_rate / self.symbol_rate
        self.phase = float(spec.get("phase_deg", rng.uniform(0, 360))) * np.pi / 180
        self.phase_noise = float(spec.get("phase_noise", 0.0))
        self.esn0_db = spec.get("esn0_db")
        self.power_db = float(spec.get("power_db", 0.0))
        self.fades = spec.get("fades", [])
        self.phase_steps = spec.get("phase_steps", [])
        # carrier frequency steps, each a change of the offset by a fraction of the symbol rate from a symbol on
        self.frequency_steps = spec.get("frequency_steps", [])
        # multipath: echoes of the carrier, each a delay in symbols, a level in dB, a phase and optionally
        # the symbols from and until which it is present
        self.echoes = spec.get("echoes", [])

        self.start_cycle = int(spec.get("start_cycle", 0))
        self.stop_cycle = int(spec.get("stop_cycle", cycles))
        self.start_time = self.start_cycle * 2 / SAMPLE_RATE
        self.start_time += float(spec.get("timing_fraction", rng.uniform(0, 1))) * self.symbol_period

        self.uw_length = int(spec.get("uw_length", 64))
        check_range("uw_length", self.uw_length, index)
        if "uw" in spec:
            self.uw_bits = np.array([int(c) for c in spec["uw"]], dtype=np.uint8)
            if len(self.uw_bits) != self.uw_length:
                raise ValueError(f"carrier {index}: uw has {len(self.uw_bits)} bits, not {self.uw_length}")
        else:
            self.uw_bits = rng.integers(0, 2, self.uw_length, dtype=np.uint8)
        self.payload_length = spec.get("payload_length", 4096)
        self.pilot_length = int(spec.get("pilot_length", 0))
        self.pilot_spacing = int(spec.get("pilot_spacing", 0))
        self.pilot_after_last = bool(spec.get("pilot_after_last", False))
        if self.pilot_length:
            check_range("pilot_length", self.pilot_length, index)
            check_range("pilot_spacing", self.pilot_spacing, index)
            if "pilot" in spec:
                self.pilot_bits = np.array([int(c) for c in spec["pilot"]], dtype=np.uint8)
            else:
                self.pilot_bits = rng.integers(0, 2, self.pilot_length, dtype=np.uint8)
        else:
            self.pilot_bits = np.zeros(0, dtype=np.uint8)
        self.uw_axis = float(spec.get("uw_axis_deg", 0.0)) * np.pi / 180

    def frame_payload_length(self):
        if isinstance(self.payload_length, list):
            value = int(self.rng.integers(self.payload_length[0], self.payload_length[1] + 1))
        else:
            value = int(self.payload_length)
        check_range("payload_length", value, self.index)
        return value

    def build_frames(self, symbols_needed):
        known = constellation("bpsk") * np.exp(1j * self.uw_axis)
        points = constellation(self.modulation)
        pieces = []
        frames = []
        total = 0
        sequence = 0
        while total < symbols_needed:
            length = self.frame_payload_length()
            bits = self.rng.integers(0, 2, length * self.bits_per_symbol, dtype=np.uint8)
            labels = bits_to_labels(bits, self.bits_per_symbol)
            frame_start = total
            pieces.append(known[self.uw_bits])
            total += self.uw_length
            pilot_positions = []
            for first in range(0, length, self.pilot_spacing or length):
                chunk = labels[first : first + (self.pilot_spacing or length)]
                pieces.append(points[chunk])
                total += len(chunk)
                last = first + len(chunk) >= length
                if self.pilot_length and (not last or self.pilot_after_last):
                    pilot_positions.append(total - frame_start)
                    pieces.append(known[self.pilot_bits])
                    total += self.pilot_length
            frames.append(
                {
                    "sequence": sequence,
                    "first_symbol": frame_start,
                    "uw_sample": self.symbol_sample(frame_start),
                    "payload_length": length,
                    "pilot_offsets": pilot_positions,
                    "labels": "".join(str(v) for v in labels),
                    "bits": pack_bits_hex(bits),
                }
            )
            sequence += 1
        return np.concatenate(pieces), frames

    def symbol_sample(self, symbol):
        return (self.start_time + symbol * self.symbol_period) * SAMPLE_RATE


def event_profile(events, symbol_time, kind):
    gain_db = np.zeros_like(symbol_time)
    silent = np.zeros(symbol_time.shape, dtype=bool)
    phase = np.zeros_like(symbol_time)
    level = 0.0
    for event in sorted(events, key=lambda e: e["at"]):
        at = float(event["at"])
        if kind == "phase":
            phase[symbol_time >= at] += float(event["deg"]) * np.pi / 180
            continue
        what = event.get("kind", "step")
        if what == "step":
            gain_db[symbol_time >= at] = float(event["db"])
            level = float(event["db"])
        elif what == "ramp":
            length = float(event["length"])
            target = float(event["db"])
            inside = (symbol_time >= at) & (symbol_time < at + length)
            gain_db[inside] = level + (target - level) * (symbol_time[inside] - at) / length
            gain_db[symbol_time >= at + length] = target
            level = target
        elif what == "los":
            silent |= (symbol_time >= at) & (symbol_time < at + float(event["length"]))
        else:
            raise ValueError(f"unknown fade kind {what}")
    if kind == "phase":
        return phase
    amplitude = 10 ** (gain_db / 20)
    amplitude[silent] = 0.0
    return amplitude


def shape(carrier, symbols, times):
    # exact pulse sum at arbitrary times, clock offset included
    u = (times - carrier.start_time) / carrier.symbol_period
    out = np.zeros(len(times), dtype=complex)
    offsets = [0.0]
    if carrier.modulation == "oqpsk":
        offsets = [0.0, 0.5]
    for rail, delay in enumerate(offsets):
        if carrier.modulation == "oqpsk":
            values = symbols.real if rail == 0 else symbols.imag
            scale = 1.0 if rail == 0 else 1j
        else:
            values = symbols
            scale = 1.0
        position = u - delay
        base = np.floor(position).astype(np.int64)
        fraction = position - base
        for m in range(-carrier.span, carrier.span + 1):
            index = base - m
            valid = (index >= 0) & (index < len(values))
            if not valid.any():
                continue
            pulse = rrc_pulse(m + fraction[valid], carrier.rolloff)
            out[valid] += scale * values[index[valid]] * pulse
    return out


def carrier_waveform(carrier, samples, noise_power):
    from scipy.signal import resample_poly

    bandwidth = carrier.symbol_rate * (1 + carrier.rolloff) + 2 * abs(carrier.offset)
    factor = 1
    while SAMPLE_RATE / (factor * 2) >= 4 * bandwidth and factor < 4096:
        factor *= 2
    slow = (samples + factor - 1) // factor + 64
    times = (np.arange(slow) - 32) * factor / SAMPLE_RATE

    duration = (carrier.stop_cycle * 2 / SAMPLE_RATE) - carrier.start_time
    needed = int(math.ceil(duration / carrier.symbol_period)) + 2 * carrier.span + 8
    symbols, frames = carrier.build_frames(max(needed, 1))

    baseband = shape(carrier, symbols, times)
    symbol_time = (times - carrier.start_time) / carrier.symbol_period
    for echo in carrier.echoes:
        gain = 10 ** (float(echo["db"]) / 20) * np.exp(1j * float(echo.get("phase_deg", 0.0)) * np.pi / 180)
        # an echo with "at" or "until" is present only from or before that symbol, for a channel change
        present = (symbol_time >= float(echo.get("at", -np.inf))) & (symbol_time < float(echo.get("until", np.inf)))
        baseband += gain * present * shape(carrier, symbols, times - float(echo["delay"]) * carrier.symbol_period)
    baseband *= event_profile(carrier.fades, symbol_time, "gain")
    rotation = event_profile(carrier.phase_steps, symbol_time, "phase")
    for step in carrier.frequency_steps:
        # turns per transmitted symbol, the clock offset included
        turns = float(step["fraction"]) * carrier.symbol_rate * carrier.symbol_period
        late = np.maximum(symbol_time - float(step["at"]), 0.0)
        rotation += 2 * np.pi * turns * late
    if carrier.phase_noise > 0:
        step_var = carrier.phase_noise * factor * carrier.symbol_rate / SAMPLE_RATE
        rotation += np.cumsum(carrier.rng.normal(0, math.sqrt(step_var), slow))
    rotation += carrier.phase + 2 * np.pi * carrier.offset * times
    baseband *= np.exp(1j * rotation)
    window = (times >= carrier.start_cycle * 2 / SAMPLE_RATE) & (times < carrier.stop_cycle * 2 / SAMPLE_RATE)
    baseband[~window] = 0.0

    if carrier.esn0_db is not None:
        power = 10 ** (float(carrier.esn0_db) / 10) * noise_power * carrier.symbol_rate / SAMPLE_RATE
    else:
        power = 10 ** (carrier.power_db / 10)
    baseband *= math.sqrt(power)

    if factor > 1:
        fast = resample_poly(baseband, factor, 1, window=("kaiser", 10.0))
    else:
        fast = baseband
    fast = fast[32 * factor : 32 * factor + samples]

    # centre exactly on the tuner word so the offset is the only error
    n = np.arange(samples, dtype=np.uint64)
    phase_word = (n * np.uint64(carrier.nco_word)) & np.uint64(2**NCO_BITS - 1)
    fast = fast * np.exp(2j * np.pi * phase_word.astype(float) / 2**NCO_BITS)
    return fast, power, frames, symbols


def write_beats(path, i_rail, q_rail, binary):
    beats = len(i_rail) // 2
    lanes = np.empty((beats, 4), dtype=np.uint16)
    lanes[:, 0] = i_rail[0::2].astype(np.int16).view(np.uint16)
    lanes[:, 1] = q_rail[0::2].astype(np.int16).view(np.uint16)
    lanes[:, 2] = i_rail[1::2].astype(np.int16).view(np.uint16)
    lanes[:, 3] = q_rail[1::2].astype(np.int16).view(np.uint16)
    words = (
        lanes[:, 0].astype(np.uint64)
        | (lanes[:, 1].astype(np.uint64) << np.uint64(16))
        | (lanes[:, 2].astype(np.uint64) << np.uint64(32))
        | (lanes[:, 3].astype(np.uint64) << np.uint64(48))
    )
    if binary:
        words.astype("<u8").tofile(path)
    else:
        with open(path, "w") as handle:
            handle.write("\n".join(f"{w:016x}" for w in words.tolist()))
            handle.write("\n")


def write_tuner_taps(path):
    # the fir and halfband taps are designed by the tuner's coefficient generator
    sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
    import nzc_tuner_coef

    sine = [int(round(32767 * math.sin(math.pi * t / 128))) for t in range(65)]
    lines = [
        "sine " + " ".join(str(v) for v in sine),
        "fir " + " ".join(str(v) for v in nzc_tuner_coef.design_fir()),
        "hb " + " ".join(str(v) for v in nzc_tuner_coef.design_halfband()),
    ]
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def write_config(path, run, cycles, carriers, backoff):
    lines = [f"run {run}", f"cycles {cycles}", f"backoff_db {backoff:.3f}"]
    for c in carriers:
        fields = {
            "modulation": c.modulation,
            "nco_word": f"{c.nco_word:08x}",
            "hb_count": c.hb_count,
            "symbol_rate": f"{c.symbol_rate:.3f}",
            "samples_per_symbol": f"{c.samples_per_symbol:.9f}",
            "rolloff": f"{c.rolloff:.4f}",
            "uw_length": c.uw_length,
            "uw": "".join(str(b) for b in c.uw_bits),
            "pilot_length": c.pilot_length,
            "pilot_spacing": c.pilot_spacing,
            "pilot": "".join(str(b) for b in c.pilot_bits) or "-",
            "start_cycle": c.start_cycle,
            "stop_cycle": c.stop_cycle,
            "bits_per_symbol": c.bits_per_symbol,
            "payload_max": max(c.payload_length) if isinstance(c.payload_length, list) else int(c.payload_length),
        }
        # symbol-domain settings the scenario chooses, passed to the testbench as they are
        fields.update({key: value for key, value in c.spec.items() if key.startswith("cfg_")})
        for key, value in fields.items():
            lines.append(f"carrier {c.index} {key} {value}")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def generate(scenario, seed, out_dir, run, binary):
    rng = np.random.default_rng(seed)
    cycles = int(scenario["cycles"])
    samples = 2 * cycles
    backoff = float(scenario.get("backoff_db", 12.0))
    noise_power = 1.0 if scenario.get("noise", True) else 0.0

    carriers = []
    for position, spec in enumerate(scenario["carriers"]):
        index = int(spec.get("index", position))
        child = np.random.default_rng(rng.integers(0, 2**63))
        carriers.append(Carrier(index, spec, child, cycles))

    total = np.zeros(samples, dtype=complex)
    expected_power = noise_power
    report = []
    for c in carriers:
        wave, power, frames, symbols = carrier_waveform(c, samples, noise_power)
        total += wave
        expected_power += power
        report.append((c, power, frames, len(symbols)))

    if noise_power > 0:
        noise_rng = np.random.default_rng(rng.integers(0, 2**63))
        sigma = math.sqrt(noise_power / 2)
        total += noise_rng.normal(0, sigma, samples) + 1j * noise_rng.normal(0, sigma, samples)

    # scale from the nominal power so fades do not move the level
    scale = FULL_SCALE * 10 ** (-backoff / 20) / math.sqrt(expected_power)
    i_rail = np.rint(total.real * scale)
    q_rail = np.rint(total.imag * scale)
    clipped = int(np.count_nonzero((i_rail > 32767) | (i_rail < -32768)))
    clipped += int(np.count_nonzero((q_rail > 32767) | (q_rail < -32768)))
    i_rail = np.clip(i_rail, -32768, 32767)
    q_rail = np.clip(q_rail, -32768, 32767)

    os.makedirs(out_dir, exist_ok=True)
    suffix = "bin" if binary else "hex"
    write_beats(os.path.join(out_dir, f"{run}.beats.{suffix}"), i_rail, q_rail, binary)
    write_config(os.path.join(out_dir, f"{run}.cfg"), run, cycles, carriers, backoff)
    write_tuner_taps(os.path.join(out_dir, f"{run}.taps"))

    summary = {
        "run": run,
        "seed": seed,
        "cycles": cycles,
        "sample_rate": SAMPLE_RATE,
        "backoff_db": backoff,
        "scale": scale,
        "clipped_samples": clipped,
        "noise_power": noise_power * scale**2,
        "carriers": [],
    }
    for c, power, frames, count in report:
        entry = {
            "index": c.index,
            "modulation": c.modulation,
            "symbol_rate": c.symbol_rate,
            "rolloff": c.rolloff,
            "centre": c.centre,
            "nco_word": c.nco_word,
            "offset": c.offset,
            "ppm": c.ppm,
            "hb_count": c.hb_count,
            "samples_per_symbol": c.samples_per_symbol,
            "esn0_db": c.esn0_db,
            "power": power * scale**2,
            "phase_deg": c.phase * 180 / np.pi,
            "start_sample": c.start_time * SAMPLE_RATE,
            "symbol_period_samples": c.symbol_period * SAMPLE_RATE,
            "start_cycle": c.start_cycle,
            "stop_cycle": c.stop_cycle,
            "uw": "".join(str(b) for b in c.uw_bits),
            "uw_axis_deg": c.uw_axis * 180 / np.pi,
            "pilot": "".join(str(b) for b in c.pilot_bits),
            "pilot_spacing": c.pilot_spacing,
            "pilot_after_last": c.pilot_after_last,
            "symbols": count,
            "fades": c.fades,
            "phase_steps": c.phase_steps,
            "echoes": c.echoes,
            "frames": frames,
        }
        if c.frequency_steps:
            entry["frequency_steps"] = c.frequency_steps
        summary["carriers"].append(entry)
        with open(os.path.join(out_dir, f"{run}.carrier{c.index}.json"), "w") as handle:
            json.dump(entry, handle)
    with open(os.path.join(out_dir, f"{run}.json"), "w") as handle:
        top = {key: value for key, value in summary.items() if key != "carriers"}
        top["carriers"] = [c.index for c in carriers]
        json.dump(top, handle, indent=1)
    return summary


def main(argv=None):
    parser = argparse.ArgumentParser(description="ADC stream and frame generator")
    parser.add_argument("scenario", help="scenario json (dv/tests/cases)")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True, help="output directory")
    parser.add_argument("--run", help="run name, defaults to the scenario name")
    parser.add_argument("--cycles", type=int, help="override the scenario length")
    parser.add_argument("--binary", action="store_true", help="little-endian 64-bit beats instead of hex")
    parser.add_argument("--trials", type=int, default=1, help="runs on seeds seed to seed + trials - 1, named run<seed>")
    args = parser.parse_args(argv)

    with open(args.scenario) as handle:
        scenario = json.load(handle)
    if args.cycles:
        scenario["cycles"] = args.cycles
    run = args.run or os.path.splitext(os.path.basename(args.scenario))[0]
    for seed in range(args.seed, args.seed + args.trials):
        name = run if args.trials == 1 else f"{run}{seed}"
        summary = generate(json.loads(json.dumps(scenario)), seed, args.out, name, args.binary)
        print(
            f"{name}: {summary['cycles']} beats, {len(summary['carriers'])} carriers, "
            f"{summary['clipped_samples']} clipped rails"
        )
    return 0


if __name__ == "__main__":
    sys.exit(main())
