#!/usr/bin/env python3
"""Payload symbol errors of one carrier in two ring images of the same stimulus, with and without the equalizer."""

import argparse
import json
import os
import struct
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import nzc_frames  # noqa: E402


def read_image(path, carrier):
    slots = {}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) == 3 and int(fields[0]) == carrier:
                slots[int(fields[1])] = bytes.fromhex(fields[2])
    return slots


def decoded(slots, report):
    """Wrong payload symbols of every transmitted frame that has a matched record, by frame sequence."""
    width = nzc_frames.BITS_PER_SYMBOL[report["modulation"]]
    period = report["symbol_period_samples"]
    frames = {}
    for slot in sorted(slots):
        image = slots[slot]
        if len(image) < 32:
            continue
        _, _, _, flags, count, _, timestamp = struct.unpack_from("<IBBHIIQ", image, 0)
        frame = min(report["frames"], key=lambda f: abs(f["uw_sample"] - timestamp))
        if abs(timestamp - frame["uw_sample"]) > 8 * period:
            continue
        symbols = frame["payload_length"]
        expected = nzc_frames.unpack_bits(frame["bits"], symbols * width)
        llrs = image[32 : 32 + count]
        wrong = 0
        for k in range(symbols):
            bits = range(k * width, (k + 1) * width)
            if any(i >= len(llrs) or not nzc_frames.decision_ok(llrs[i], expected[i]) for i in bits):
                wrong += 1
        frames[frame["sequence"]] = (wrong, flags)
    return frames


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("with_image", help="ring image of the run with the equalizer")
    parser.add_argument("without_image", help="ring image of the same stimulus with the equalizer off")
    parser.add_argument("--out", required=True, help="generator output directory")
    parser.add_argument("--run", required=True)
    parser.add_argument("--carrier", type=int, default=0)
    args = parser.parse_args(argv)

    with open(os.path.join(args.out, f"{args.run}.carrier{args.carrier}.json")) as handle:
        report = json.load(handle)
    runs = {
        "with": decoded(read_image(args.with_image, args.carrier), report),
        "without": decoded(read_image(args.without_image, args.carrier), report),
    }
    delivered = set(runs["with"]) | set(runs["without"])
    if not delivered:
        print(f"equalizer: carrier {args.carrier}: no frame delivered with or without the equalizer")
        return 1

    # a frame that one run did not deliver counts every payload symbol as wrong in that run
    span = [f for f in report["frames"] if min(delivered) <= f["sequence"] <= max(delivered)]
    total = sum(f["payload_length"] for f in span)
    rates = {}
    for name, frames in runs.items():
        errors = sum(frames[f["sequence"]][0] if f["sequence"] in frames else f["payload_length"] for f in span)
        symbols = sum(f["payload_length"] for f in span if f["sequence"] in frames)
        inside = sum(wrong for wrong, _ in frames.values())
        flagged = sum(1 for _, flags in frames.values() if flags & nzc_frames.EXCUSED)
        rates[name] = errors / total
        print(
            f"equalizer: carrier {args.carrier} {name} the equalizer: {len(frames)} of {len(span)} frames "
            f"delivered ({flagged} flagged), {inside} symbol errors in {symbols} delivered payload symbols, "
            f"{errors} of {total} counting undelivered frames as wrong (SER {rates[name]:.2e})"
        )
    if rates["with"] >= rates["without"]:
        print(f"equalizer: carrier {args.carrier}: the equalizer does not lower the symbol error rate")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
