#!/usr/bin/env python3
import argparse
import json
import math
import os
import struct
import sys

import numpy as np
from scipy import integrate, optimize, signal, special

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import nzc_gen  # noqa: E402

ORDER = {"bpsk": 2, "qpsk": 4, "oqpsk": 4, "8psk": 8}

# record flags of a frame that timing, carrier and frame lock do not wholly cover
FLAG_TIMING_UNLOCK = 7
FLAG_ACQUIRE = 13
LOCK_FLAGS = (1 << FLAG_TIMING_UNLOCK) | (1 << FLAG_ACQUIRE)


def qfunc(x):
    return 0.5 * special.erfc(x / math.sqrt(2))


def ser_theory(modulation, esn0_db):
    # coherent detection in AWGN, Craig's integral for M above 4
    esn0 = 10 ** (np.asarray(esn0_db, dtype=float) / 10)
    order = ORDER[modulation]
    if order == 2:
        return qfunc(np.sqrt(2 * esn0))
    if order == 4:
        q = qfunc(np.sqrt(esn0))
        return 2 * q - q * q

    def one(value):
        bound = (order - 1) * math.pi / order
        factor = value * math.sin(math.pi / order) ** 2
        result, _ = integrate.quad(lambda th: math.exp(-factor / math.sin(th) ** 2), 0, bound)
        return result / math.pi

    return np.vectorize(one)(esn0)


def esn0_for_ser(modulation, ser):
    return optimize.brentq(lambda db: float(ser_theory(modulation, db)) - ser, -10.0, 30.0, xtol=1e-6)


def implementation_loss(modulation, esn0_db, measured_ser):
    # positive when the measured point needs more Es/N0 than theory
    if measured_ser <= 0:
        return float("-inf")
    if measured_ser >= float(ser_theory(modulation, -10.0)):
        return float("inf")
    return esn0_db - esn0_for_ser(modulation, measured_ser)


def loop_gains(bn_t, zeta, detector_gain, nco_gain=1.0):
    # second-order PI loop from noise bandwidth and damping
    theta = bn_t / (zeta + 0.25 / zeta)
    denominator = (1 + 2 * zeta * theta + theta * theta) * detector_gain * nco_gain
    kp = 4 * zeta * theta / denominator
    ki = 4 * theta * theta / denominator
    return kp, ki


def pll_jitter_theory(bn_t, esn0_db):
    # linear high-snr approximation for a decision-directed loop, rad^2
    return bn_t / (10 ** (esn0_db / 10))


def hard_decision(modulation, values):
    points = nzc_gen.constellation(modulation)
    distance = np.abs(values[:, None] - points[None, :])
    return np.argmin(distance, axis=1)


def lagrange_cubic(x, base, mu):
    # taps at base-1, base, base+1, base+2
    xm1, x0, x1, x2 = x[base - 1], x[base], x[base + 1], x[base + 2]
    c0 = x0
    c1 = -xm1 / 3 - x0 / 2 + x1 - x2 / 6
    c2 = xm1 / 2 - x0 + x1 / 2
    c3 = -xm1 / 6 + x0 / 2 - x1 / 2 + x2 / 6
    return ((c3 * mu + c2) * mu + c1) * mu + c0


class FloatReceiver:
    def __init__(self, carrier, timing_bn=0.005, phase_bn=0.01, zeta=0.707):
        self.carrier = carrier
        self.modulation = carrier["modulation"]
        self.decimation = 4 * 2 ** carrier["hb_count"]
        self.sps = carrier["samples_per_symbol"]
        self.timing_gains = loop_gains(timing_bn, zeta, 1.0)
        self.phase_gains = loop_gains(phase_bn, zeta, 1.0)
        self.acquire_gains = loop_gains(2 * phase_bn, zeta, 1.0)
        self.phase_bn = phase_bn

    def tune(self, samples):
        n = np.arange(len(samples), dtype=np.uint64)
        word = np.uint64(self.carrier["nco_word"])
        phase = ((n * word) & np.uint64(0xFFFFFFFF)).astype(float) / 2**32
        mixed = samples * np.exp(-2j * np.pi * phase)
        return signal.resample_poly(mixed, 1, self.decimation, window=("kaiser", 10.0))

    def matched_filter(self, baseband):
        span = 16 if self.carrier["rolloff"] < 0.15 else 10
        length = int(math.ceil(span * self.sps))
        taps = nzc_gen.rrc_pulse(np.arange(-length, length + 1) / self.sps, self.carrier["rolloff"])
        taps /= np.sqrt(np.sum(taps**2) * self.sps)
        return np.convolve(baseband, taps, mode="same")

    def genie_symbols(self, filtered, count):
        # ideal timing from the generator's record
        start = self.carrier["start_sample"] / self.decimation
        period = self.carrier["symbol_period_samples"] / self.decimation
        positions = start + np.arange(count) * period
        keep = (positions >= 1) & (positions < len(filtered) - 3)
        positions = positions[keep]
        base = np.floor(positions).astype(int)
        values = lagrange_cubic(filtered, base, positions - base)
        if self.modulation == "oqpsk":
            late = positions + period / 2
            late = np.minimum(late, len(filtered) - 3.0001)
            late_base = np.floor(late).astype(int)
            values = values.real + 1j * lagrange_cubic(filtered, late_base, late - late_base).imag
        return values

    def track_timing(self, filtered, first, count):
        # gardner detector on T/2 outputs of a cubic interpolator, PI loop on the step
        filtered = filtered / np.sqrt(np.mean(np.abs(filtered[first:]) ** 2))
        step = self.sps / 2
        kp, ki = self.timing_gains
        position = float(first)
        integrator = 0.0
        half = []
        while len(half) < 2 * count + 2 and position < len(filtered) - 3:
            base = int(position)
            half.append(lagrange_cubic(filtered, np.array([base]), np.array([position - base]))[0])
            if len(half) >= 3 and len(half) % 2 == 1:
                previous, middle, current = half[-3], half[-2], half[-1]
                error = np.real(np.conj(middle) * (previous - current))
                integrator += ki * error
                position += (kp * error + integrator) * step
            position += step
        on_time = np.array(half[0::2])
        return on_time / np.sqrt(np.mean(np.abs(on_time) ** 2))

    def track_phase(self, symbols, known, acquire=2000, start=(0.0, 0.0)):
        # decision-directed PLL, data-aided on unique words and pilots, wider during acquisition
        points = nzc_gen.constellation(self.modulation)
        phase, integrator = start
        output = np.empty(len(symbols), dtype=complex)
        estimate = np.empty(len(symbols))
        for k, value in enumerate(symbols):
            kp, ki = self.acquire_gains if k < acquire else self.phase_gains
            rotated = value * np.exp(-1j * phase)
            reference = known.get(k)
            if reference is None:
                reference = points[np.argmin(np.abs(rotated - points))]
            error = np.angle(rotated * np.conj(reference))
            output[k] = rotated
            estimate[k] = phase
            integrator += ki * error
            phase += kp * error + integrator
        return output, estimate


def known_symbols(record, received):
    # frame positions from a rotation-blind unique word search
    uw = np.array([1.0 - 2 * int(b) for b in record["uw"]]) * np.exp(1j * np.deg2rad(record.get("uw_axis_deg", 0.0)))
    pilot = np.array([1.0 - 2 * int(b) for b in record["pilot"]]) * np.exp(1j * np.deg2rad(record.get("uw_axis_deg", 0.0)))
    window = min(len(received), record["frames"][0]["payload_length"] * 2 + 4 * len(uw) + 2048)
    correlation = np.abs(np.correlate(received[:window], uw, mode="valid"))
    lag = int(np.argmax(correlation))
    nearest = min(record["frames"], key=lambda frame: abs(frame["first_symbol"] - lag))
    shift = lag - nearest["first_symbol"]
    known = {}
    starts = []
    drift = 0
    for frame in record["frames"]:
        # follow a timing slip by searching each unique word near where it should be
        start = frame["first_symbol"] + shift + drift
        best = None
        for candidate in range(start - 4, start + 5) if start >= 4 else []:
            if candidate >= 0 and candidate + len(uw) <= len(received):
                value = abs(np.sum(received[candidate : candidate + len(uw)] * np.conj(uw)))
                if best is None or value > best[0]:
                    best = (value, candidate)
        if best is not None:
            drift += best[1] - start
            start = best[1]
        starts.append(start)
        for k, value in enumerate(uw):
            known[start + k] = value
        for offset in frame["pilot_offsets"]:
            for k, value in enumerate(pilot):
                known[start + offset + k] = value
    return {k: v for k, v in known.items() if 0 <= k < len(received)}, shift, starts


def align_and_count(modulation, received, carrier_record, skip=0, starts=None):
    # resolve the phase ambiguity on the first unique word, then count symbol errors in payloads
    order = ORDER[modulation]
    transmitted = []
    for frame in carrier_record["frames"]:
        transmitted.append((frame["first_symbol"], frame))
    uw = np.array([1.0 - 2 * int(b) for b in carrier_record["uw"]])
    uw = uw * np.exp(1j * np.deg2rad(carrier_record.get("uw_axis_deg", 0.0)))
    correlation = np.abs(np.correlate(received[: 4 * len(uw) + 70000], uw, mode="valid"))
    lag = int(np.argmax(correlation))
    first_frame = min(transmitted, key=lambda item: abs(item[0] - lag))
    shift = lag - first_frame[0]
    rotation = np.angle(np.sum(received[lag : lag + len(uw)] * np.conj(uw)))
    quadrant = 2 * np.pi / max(order, 2) if order > 2 else np.pi
    rotation = quadrant * np.round(rotation / quadrant)
    derotated = received * np.exp(-1j * rotation)
    symbols = 0
    errors = 0
    for number, (start, frame) in enumerate(transmitted):
        labels = np.array([int(c) for c in frame["labels"]])
        uw_len = len(uw)
        spacing = carrier_record["pilot_spacing"] or len(labels)
        pilot_len = len(carrier_record["pilot"])
        cursor = (starts[number] if starts else start + shift) + uw_len
        for first in range(0, len(labels), spacing):
            chunk = labels[first : first + spacing]
            if cursor >= skip and cursor + len(chunk) <= len(derotated):
                decided = hard_decision(modulation, derotated[cursor : cursor + len(chunk)])
                errors += int(np.count_nonzero(decided != chunk))
                symbols += len(chunk)
            cursor += len(chunk)
            last = first + len(chunk) >= len(labels)
            if pilot_len and (not last or carrier_record.get("pilot_after_last")):
                cursor += pilot_len
    return symbols, errors


def read_beats(path):
    if path.endswith(".bin"):
        words = np.fromfile(path, dtype="<u8")
    else:
        words = np.array([int(line, 16) for line in open(path) if line.strip()], dtype=np.uint64)
    lanes = [((words >> np.uint64(16 * k)) & np.uint64(0xFFFF)).astype(np.uint16).view(np.int16) for k in range(4)]
    samples = np.empty(2 * len(words), dtype=complex)
    samples[0::2] = lanes[0] + 1j * lanes[1].astype(float)
    samples[1::2] = lanes[2] + 1j * lanes[3].astype(float)
    return samples


def check_run(directory, run, index, mode, skip):
    with open(os.path.join(directory, f"{run}.carrier{index}.json")) as handle:
        record = json.load(handle)
    beats = os.path.join(directory, f"{run}.beats.hex")
    if not os.path.exists(beats):
        beats = os.path.join(directory, f"{run}.beats.bin")
    samples = read_beats(beats)
    receiver = FloatReceiver(record)
    filtered = receiver.matched_filter(receiver.tune(samples))
    starts = None
    if mode == "genie":
        received = receiver.genie_symbols(filtered, record["symbols"])
        received *= np.exp(-1j * np.deg2rad(record["phase_deg"]))
        times = (record["start_sample"] + np.arange(len(received)) * record["symbol_period_samples"]) / 900e6
        received *= np.exp(-2j * np.pi * record["offset"] * times)
        received /= np.sqrt(np.mean(np.abs(received) ** 2))
        jitter = None
    else:
        first = int(math.ceil(record["start_sample"] / receiver.decimation)) + 2
        on_time = receiver.track_timing(filtered, first, record["symbols"])
        known, shift, starts = known_symbols(record, on_time)
        times = (record["start_sample"] + (np.arange(len(on_time)) - shift) * record["symbol_period_samples"]) / 900e6
        truth = np.deg2rad(record["phase_deg"]) + 2 * np.pi * record["offset"] * times

        # the loop starts where a converged coarse FLL would leave it, so only tracking is measured
        received, estimate = receiver.track_phase(on_time, known, skip // 2, (truth[0], truth[1] - truth[0]))
        residual = np.angle(np.exp(1j * (estimate - truth)))[skip:]
        residual = np.angle(np.exp(1j * (residual - np.angle(np.mean(np.exp(1j * residual))))))
        jitter = float(np.var(residual))
    symbols, errors = align_and_count(record["modulation"], received, record, skip, starts)
    ser = errors / symbols if symbols else float("nan")
    return record, symbols, errors, ser, jitter


def ring_ser(rings_path, directory, run):
    # symbol errors from the LLR signs of every whole frame from the first frame recorded in lock on
    import nzc_frames

    rows = []
    for index, ring in sorted(nzc_frames.read_rings(rings_path).items()):
        with open(os.path.join(directory, f"{run}.carrier{index}.json")) as handle:
            record = json.load(handle)
        width = nzc_frames.BITS_PER_SYMBOL[record["modulation"]]
        period = record["symbol_period_samples"]
        records = []
        for image in ring["slots"].values():
            if len(image) >= 32:
                records.append((struct.unpack_from("<IBBHIIQ", image, 0), image))
        records.sort(key=lambda item: item[0][6])
        symbols = errors = frames = flagged = skipped = 0
        first = None
        for (_, _, _, flags, count, _, timestamp), image in records:
            frame = min(record["frames"], key=lambda f: abs(f["uw_sample"] - timestamp))
            expected = nzc_frames.unpack_bits(frame["bits"], frame["payload_length"] * width)
            llrs = image[32 : 32 + count]
            if abs(timestamp - frame["uw_sample"]) > 8 * period or count != len(expected) or len(llrs) != count:
                skipped += 1
                continue
            wrong = [(llr >= 0x80) != (bit == 1) or llr == 0 for llr, bit in zip(llrs, expected)]
            frame_errors = sum(any(wrong[k : k + width]) for k in range(0, count, width))
            # errors per pilot interval show where a frame went wrong
            spacing = width * (record["pilot_spacing"] or frame["payload_length"])
            blocks = [sum(any(wrong[k : k + width]) for k in range(start, min(start + spacing, count), width))
                      for start in range(0, count, spacing)]
            counted = first is not None or not flags & LOCK_FLAGS
            print(
                f"ser: carrier {index} frame at symbol {frame['first_symbol']} flags 0x{flags:04x}: "
                f"{frame_errors}/{count // width}, by pilot interval {blocks}{'' if counted else ', before lock'}"
            )
            if not counted:
                skipped += 1
                continue
            if first is None:
                first = frame["first_symbol"]
            errors += frame_errors
            symbols += count // width
            frames += 1
            flagged += 1 if flags & nzc_frames.EXCUSED else 0
        rows.append((index, record, symbols, errors, frames, flagged, skipped, first))
    return rows


def main(argv=None):
    parser = argparse.ArgumentParser(description="symbol error rate theory and floating-point receiver")
    sub = parser.add_subparsers(dest="command", required=True)
    table = sub.add_parser("ser", help="theory table")
    table.add_argument("--mod", default="qpsk")
    table.add_argument("--esn0", type=float, nargs="+", default=[4, 6, 8, 10, 12])
    inverse = sub.add_parser("esn0", help="Es/N0 for a symbol error rate")
    inverse.add_argument("--mod", default="qpsk")
    inverse.add_argument("--ser", type=float, default=1e-2)
    check = sub.add_parser("check", help="floating-point receiver on a generated run")
    check.add_argument("directory")
    check.add_argument("run")
    check.add_argument("--carrier", type=int, default=0)
    check.add_argument("--mode", choices=["genie", "track"], default="genie")
    check.add_argument("--skip", type=int, default=0, help="symbols left for acquisition")
    check.add_argument("--limit-db", type=float, default=0.3)
    rings = sub.add_parser("rings", help="symbol error rate of a top-level run's ring image")
    rings.add_argument("image")
    rings.add_argument("--out", required=True, help="generator output directory")
    rings.add_argument("--run", required=True)
    rings.add_argument("--min-symbols", type=int, default=20000)
    rings.add_argument("--limit-db", type=float, default=0.3)
    args = parser.parse_args(argv)

    if args.command == "rings":
        status = 0
        rows = ring_ser(args.image, args.out, args.run)
        for index, record, symbols, errors, frames, flagged, skipped, first in rows:
            esn0 = float(record["esn0_db"])
            ser = errors / symbols if symbols else float("nan")
            theory = float(ser_theory(record["modulation"], esn0))
            loss = implementation_loss(record["modulation"], esn0, ser) if errors else float("-inf")
            print(
                f"ser: carrier {index} {record['modulation']} Es/N0 {esn0} dB: {errors}/{symbols} SER {ser:.4e} "
                f"theory {theory:.4e}, measured Es/N0 offset {loss:+.3f} dB (limit {args.limit_db}); "
                f"{frames} frames from symbol {first} ({flagged} flagged), {skipped} left out"
            )
            if symbols < args.min_symbols or not abs(loss) <= args.limit_db:
                status = 1
        return status

    if args.command == "ser":
        for value in args.esn0:
            print(f"{args.mod} Es/N0 {value:6.2f} dB SER {float(ser_theory(args.mod, value)):.6e}")
        return 0
    if args.command == "esn0":
        print(f"{args.mod} SER {args.ser:.3e} at Es/N0 {esn0_for_ser(args.mod, args.ser):.4f} dB")
        return 0

    record, symbols, errors, ser, jitter = check_run(args.directory, args.run, args.carrier, args.mode, args.skip)
    esn0 = record["esn0_db"]
    theory = float(ser_theory(record["modulation"], esn0))
    loss = implementation_loss(record["modulation"], esn0, ser) if errors else float("-inf")
    line = f"carrier {args.carrier} {record['modulation']} Es/N0 {esn0} dB: {errors}/{symbols} SER {ser:.4e}"
    line += f" theory {theory:.4e} loss {loss:.3f} dB"
    if jitter is not None:
        line += f" phase error var {jitter:.4e} rad^2 (linear theory {pll_jitter_theory(0.01, esn0):.4e})"
    print(line)
    return 0 if abs(loss) <= args.limit_db or (errors == 0 and theory * symbols < 3) else 1


if __name__ == "__main__":
    sys.exit(main())
