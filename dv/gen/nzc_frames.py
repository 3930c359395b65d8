#!/usr/bin/env python3
"""Compare the frames in the ring images of a top-level run with the generator's transmitted payload."""

import argparse
import json
import os
import struct
import sys

from scipy.stats import binom

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import nzc_theory  # noqa: E402

# every record flag excuses a frame from the payload comparison except input overrange and saturation,
# which mark a frame without saying that its data is unreliable
FLAG_OVR = 1
FLAG_SLIP = 2
FLAG_CTX_ERROR = 5
FLAG_TIMING_UNLOCK = 7
FLAG_SATURATION = 11
FLAG_CARRIER_DROP = 12
FLAG_ACQUIRE = 13
EXCUSED = 0xFFFF & ~((1 << FLAG_OVR) | (1 << FLAG_SATURATION))
# the stamp bounds hold for a frame without TIMING_UNLOCK, ACQUIRE and SLIP, and a context error can zero
# the field
STAMP_UNCHECKED = (1 << FLAG_CTX_ERROR) | (1 << FLAG_TIMING_UNLOCK) | (1 << FLAG_ACQUIRE) | (1 << FLAG_SLIP)
BITS_PER_SYMBOL = {"bpsk": 1, "qpsk": 2, "oqpsk": 2, "8psk": 3}
FLAG_NAMES = ["DISC", "OVR", "SLIP", "UNCHECKED", "TRUNCATED", "CTX_ERROR", "LOS", "TIMING_UNLOCK", "EQ_RESET",
              "FLYWHEEL", "OVERFLOW", "SATURATION", "CARRIER_DROP", "ACQUIRE"]
# --channel-errors: a frame may hold the symbol errors that a binomial at twice the theoretical symbol error
# rate exceeds with at most this probability
CHANNEL_RATE_FACTOR = 2.0
CHANNEL_TAIL = 1e-6


def stamp_checked(flags):
    """A record without TIMING_UNLOCK, ACQUIRE, SLIP and CTX_ERROR carries its word's instant, whatever its data."""
    return not flags & STAMP_UNCHECKED


def stamp_window(report):
    """Lowest and highest stamp less the unique word's input instant, in input samples (Frame stage, Timestamp)."""
    filtered = 2 ** (report["hb_count"] + 2)
    period = report["symbol_period_samples"]
    # job-start fraction (stamp early only), rounding of TS_OFFSET, loop deviation within a job
    low = -(1.0 + 0.5 + 0.1) * filtered - 1.0
    high = (0.5 + 0.1) * filtered
    # phase error of the locked timing loop
    low -= period / 8
    high += period / 8
    # an oqpsk carrier whose loops settled half a symbol away with the rails swapped
    if report["modulation"] == "oqpsk":
        low -= period / 2
        high += period / 2
    # the timing loop and the equalizer can take the symbol anywhere over the span of the channel's paths
    span = max([abs(float(echo["delay"])) for echo in report.get("echoes", [])] + [0.0]) * period
    return low - span, high + span


def read_rings(path):
    rings = {}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "carrier":
                rings[int(fields[1])] = {"slots": {}}
            elif fields[0] == "slot" and len(fields) == 4:
                rings[int(fields[1])]["slots"][int(fields[2])] = bytes.fromhex(fields[3])
    return rings


def unpack_bits(text, count):
    data = bytes.fromhex(text)
    return [(data[i // 8] >> (7 - i % 8)) & 1 for i in range(count)]


def flag_text(flags):
    return "|".join(name for bit, name in enumerate(FLAG_NAMES) if flags >> bit & 1) or "none"


def decision_ok(llr, bit):
    return (llr >= 0x80) == (bit == 1) and llr != 0


def channel_limit(report, symbols):
    """Symbol errors of a frame of this many payload symbols that the carrier's Es/N0 explains."""
    if report.get("esn0_db") is None:
        return 0
    rate = CHANNEL_RATE_FACTOR * float(nzc_theory.ser_theory(report["modulation"], float(report["esn0_db"])))
    return int(binom.isf(CHANNEL_TAIL, symbols, min(rate, 1.0)))


def check_carrier(index, slots, report, channel=False):
    """Only the record's flags excuse a frame, so an unflagged frame must carry exactly the transmitted payload,
    or under channel no more symbol errors than channel_limit allows."""
    frames = report["frames"]
    bits_per_symbol = BITS_PER_SYMBOL[report["modulation"]]
    period = report["symbol_period_samples"]
    exact = 0
    excused = 0
    drops = 0
    drop_only = []
    clean = {}
    failures = []
    misplaced = []
    offsets = []
    stamps = []
    unflagged = []
    flagged = []
    low, high = stamp_window(report)
    for slot in sorted(slots):
        image = slots[slot]
        if len(image) < 32:
            failures.append(f"slot {slot}: {len(image)} bytes, no whole record")
            continue
        sequence, carrier, modulation, flags, count, dropped, timestamp = struct.unpack_from("<IBBHIIQ", image, 0)
        if carrier != index:
            failures.append(f"slot {slot}: record of carrier {carrier}")
            continue
        frame = min(frames, key=lambda f: abs(f["uw_sample"] - timestamp))
        offset = timestamp - frame["uw_sample"]
        matched = abs(offset) <= 8 * period
        expected = unpack_bits(frame["bits"], frame["payload_length"] * bits_per_symbol)
        llrs = image[32 : 32 + count]
        whole = matched and count == len(expected) and len(llrs) == count
        wrong = [i for i, (llr, bit) in enumerate(zip(llrs, expected)) if not decision_ok(llr, bit)]
        errors = len({i // bits_per_symbol for i in wrong})
        limit = channel_limit(report, frame["payload_length"]) if channel else 0
        clean[frame["sequence"]] = whole and not wrong
        if stamp_checked(flags):
            stamps.append(offset)
            if not low <= offset <= high:
                misplaced.append(
                    f"slot {slot} frame {frame['sequence']} (flags {flags:04x}): timestamp {timestamp} is "
                    f"{offset:.1f} samples from the unique word, outside {low:.1f} to {high:.1f}"
                )
        # frames whose only excusing flag is CARRIER_DROP: wrong data caught by the drop alone, or a clean
        # frame, which is a false alarm unless the window reached it from a damaged neighbour
        if flags & EXCUSED == 1 << FLAG_CARRIER_DROP:
            if whole and not wrong:
                drop_only.append((frame["sequence"], f"slot {slot} frame {frame['sequence']}"))
            elif whole:
                drops += 1
        # a flagged frame is never failed, and counts as error-free only where every decision matches
        if flags & EXCUSED and (not whole or wrong):
            excused += 1
            continue
        if not matched:
            failures.append(f"slot {slot}: timestamp {timestamp} is {offset:.1f} samples from the nearest frame")
            continue
        if not whole:
            failures.append(
                f"slot {slot} frame {frame['sequence']}: {count} LLRs ({len(llrs)} in memory), "
                f"{len(expected)} bits sent"
            )
            continue
        if errors > limit:
            failures.append(
                f"slot {slot} frame {frame['sequence']} (flags {flags:04x}): {len(wrong)} of {count} hard "
                f"decisions differ, first at bit {wrong[0]}, {errors} symbol errors, {limit} allowed"
            )
            continue
        if not flags & EXCUSED and low <= offset <= high:
            unflagged.append((frame["uw_sample"], frame["sequence"], errors))
        elif flags & EXCUSED:
            flagged.append(flags)
        offsets.append(offset)
        exact += 1
    false_drops = [
        f"{name}: error-free and flagged CARRIER_DROP only, both neighbours error-free"
        for sequence, name in drop_only
        if clean.get(sequence - 1, False) and clean.get(sequence + 1, False)
    ]
    return exact, excused, failures, misplaced, offsets, drops, false_drops, stamps, sorted(unflagged), flagged


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("rings", help="ring image written by the testbench")
    parser.add_argument("--out", required=True, help="generator output directory")
    parser.add_argument("--run", required=True)
    parser.add_argument("--min-frames", type=int, default=3, help="error-free frames required on the first carrier")
    parser.add_argument("--min-other", type=int, default=1, help="error-free frames required on the others")
    parser.add_argument(
        "--require-drop", action="store_true", help="a frame with wrong data excused by CARRIER_DROP alone"
    )
    parser.add_argument(
        "--channel-errors",
        action="store_true",
        help="count an unflagged frame as correct with up to K symbol errors, K being the count that a binomial "
        "over its payload symbols at twice the theoretical symbol error rate of the carrier's Es/N0 exceeds "
        "with a probability of at most 1e-6 (45 of 1,024 symbols at a rate of 1e-2, 0 for QPSK at 20 dB)",
    )
    parser.add_argument(
        "--first-within",
        type=int,
        metavar="SYMBOLS",
        help="the first carrier must write a correct unflagged frame whose unique word starts within SYMBOLS "
        "symbol periods of its START",
    )
    parser.add_argument("--start-beat", type=int, default=0, help="stream beat of the first carrier's START")
    args = parser.parse_args(argv)

    rings = read_rings(args.rings)
    status = 0
    drops_seen = 0
    for index, ring in sorted(rings.items()):
        with open(os.path.join(args.out, f"{args.run}.carrier{index}.json")) as handle:
            report = json.load(handle)
        exact, excused, failures, misplaced, offsets, drops, false_drops, stamps, unflagged, flagged = check_carrier(
            index, ring["slots"], report, args.channel_errors
        )
        need = args.min_frames if index == min(rings) else args.min_other
        spread = f", timestamp offsets {min(offsets):.1f} to {max(offsets):.1f} samples" if offsets else ""
        low, high = stamp_window(report)
        period = report["symbol_period_samples"]
        if stamps:
            spread += (
                f", {len(stamps)} stamps checked at {min(stamps) / period:.3f} to {max(stamps) / period:.3f} "
                f"symbol periods (tolerance {low / period:.3f} to {high / period:.3f})"
            )
        kind = "correct" if args.channel_errors else "error-free"
        print(
            f"frames: carrier {index}: {exact} {kind}, {excused} flagged, {len(failures)} bad, {len(misplaced)} misplaced, "
            f"{drops} caught by CARRIER_DROP alone{spread}"
        )
        for text in (failures + misplaced + false_drops)[:5]:
            print(f"frames: carrier {index}: {text}")
        # a run with a channel disturbance may flag error-free frames around it
        problems = []
        if failures:
            problems.append(f"bad: {len(failures)} frames with wrong data or a wrong length or timestamp")
        if misplaced:
            problems.append(f"stamp: {len(misplaced)} frames without TIMING_UNLOCK, ACQUIRE and SLIP stamped outside "
                            f"{low:.1f} to {high:.1f} samples from their unique word")
        if false_drops and not args.require_drop:
            problems.append(f"drop: {len(false_drops)} error-free frames flagged CARRIER_DROP alone")
        if exact < need:
            problems.append(f"count: {exact} {kind} frames, {need} required")
        if args.first_within is not None and index == min(rings):
            if unflagged:
                sample, sequence, errors = unflagged[0]
                after = (sample - 2 * args.start_beat) / period
                print(
                    f"frames: carrier {index}: first correct unflagged frame {sequence}, {errors} symbol errors, "
                    f"unique word {after:.0f} symbols after START"
                )
                if after > args.first_within:
                    problems.append(f"first: frame {sequence} starts {after:.0f} symbols after START, {args.first_within} allowed")
            elif flagged:
                names = sorted({flag_text(flags) for flags in flagged})
                problems.append(f"first: no correct unflagged frame, the {len(flagged)} correct frames are flagged "
                                f"{', '.join(names)}")
            else:
                problems.append("first: no correct unflagged frame")
        for text in problems:
            print(f"frames: carrier {index}: FAIL {text}")
        if problems:
            status = 1
        drops_seen += drops
    if args.require_drop and drops_seen == 0:
        print("frames: FAIL drop: no frame with wrong data flagged CARRIER_DROP alone")
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
