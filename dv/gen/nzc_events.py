#!/usr/bin/env python3
"""Check a top-level run's channel events against the generator's fades and phase steps."""

import argparse
import json
import os
import struct
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import nzc_frames  # noqa: E402

STATUS_LOS = 1 << 2
STATUS_TIMING_LOCK = 1 << 3
STATUS_FRAME_LOCK = 1 << 5
IRQ_LOS = 1 << 1
IRQ_SLIP = 1 << 2
IRQ_TIMING_UNLOCK = 1 << 3
IRQ_EQ_RESET = 1 << 5
FLAG_SLIP = 1 << 2
FLAG_TIMING_UNLOCK = 1 << 7
FLAG_EQ_RESET = 1 << 8
# saturation and input overrange mark a frame but do not excuse wrong data
NOT_EXCUSING = (1 << 1) | (1 << 11)


def read_events(path):
    events = {}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) == 8 and fields[0] == "beat":
                beat, carrier = int(fields[1]), int(fields[3])
                events.setdefault(carrier, []).append((beat, int(fields[5], 16), int(fields[7], 16)))
    return events


def records(slots, report):
    period = report["symbol_period_samples"]
    out = []
    for slot in sorted(slots):
        image = slots[slot]
        if len(image) < 32:
            out.append({"slot": slot, "error": f"{len(image)} bytes, no whole record"})
            continue
        _, _, _, flags, count, _, timestamp = struct.unpack_from("<IBBHIIQ", image, 0)
        frame = min(report["frames"], key=lambda f: abs(f["uw_sample"] - timestamp))
        if abs(timestamp - frame["uw_sample"]) > 8 * period:
            out.append({"slot": slot, "flags": flags, "error": f"timestamp {timestamp} matches no frame"})
            continue
        width = nzc_frames.BITS_PER_SYMBOL[report["modulation"]]
        expected = nzc_frames.unpack_bits(frame["bits"], frame["payload_length"] * width)
        llrs = image[32 : 32 + count]
        wrong = sum((llr >= 0x80) != (bit == 1) or llr == 0 for llr, bit in zip(llrs, expected))
        if count != len(expected) or len(llrs) != count:
            wrong += abs(len(expected) - len(llrs)) + 1
        out.append({"slot": slot, "frame": frame, "flags": flags, "wrong": wrong, "count": count,
                    "offset": timestamp - frame["uw_sample"]})
    return out


def symbols_between(first_beat, second_beat, period):
    return (second_beat - first_beat) * 2.0 / period


def check_carrier(index, report, log, ring, limits, last_beat):
    problems = []
    notes = []
    period = report["symbol_period_samples"]
    start = report["start_sample"]
    frame_symbols = {f["sequence"]: f["first_symbol"] for f in report["frames"]}

    def beat_of(symbol):
        return (start + symbol * period) / 2.0

    # loss of signal, timing unlock and reacquisition per silent interval
    silent = []
    for fade in report["fades"]:
        if fade.get("kind") != "los":
            continue
        at, length = float(fade["at"]), float(fade["length"])
        silent.append((at, at + length))
        fall, back = beat_of(at), beat_of(at + length)
        seen = [(b, s, r) for b, s, r in log if b >= fall]
        los = next((b for b, s, r in seen if s & STATUS_LOS or r & IRQ_LOS), None)
        if los is None:
            problems.append(f"fade at symbol {at:.0f}: loss of signal never reported")
        else:
            latency = symbols_between(fall, los, period)
            notes.append(f"fade at symbol {at:.0f}: loss of signal reported after {latency:.0f} symbols")
            if latency > limits.los:
                problems.append(f"fade at symbol {at:.0f}: loss of signal after {latency:.0f} symbols, limit {limits.los}")
        if limits.unlock:
            unlock = next((b for b, s, r in seen if r & IRQ_TIMING_UNLOCK), None)
            status_low = any(not s & STATUS_TIMING_LOCK for b, s, r in seen if b < back)
            flagged = any(
                "frame" in r and r["flags"] & FLAG_TIMING_UNLOCK and r["frame"]["first_symbol"] <= at + length
                and r["frame"]["first_symbol"] + r["frame"]["payload_length"] >= at - 2 * r["frame"]["payload_length"]
                for r in ring
            )
            if unlock is None or not status_low or not flagged:
                problems.append(
                    f"fade at symbol {at:.0f}: timing unlock interrupt {unlock is not None}, status low "
                    f"{status_low}, frame flagged {flagged}"
                )
            else:
                notes.append(f"fade at symbol {at:.0f}: timing unlock reported after "
                             f"{symbols_between(fall, unlock, period):.0f} symbols, frame flagged")
        if limits.reacquire:
            if last_beat < back + limits.reacquire * period / 2.0:
                problems.append(f"fade at symbol {at:.0f}: the stimulus ends before the reacquisition limit")
                continue
            lost = next((b for b, s, r in seen if not s & STATUS_FRAME_LOCK), None)
            again = next((b for b, s, r in seen if b >= back and s & STATUS_FRAME_LOCK and lost is not None and b > lost),
                         None)
            if lost is None:
                # the flywheel held frame lock across the fade, so the carrier is back with its first error-free
                # frame after the return, counted to the end of that frame
                ends = sorted(f["first_symbol"] for f in report["frames"])
                good = next((r["frame"]["first_symbol"] for r in sorted(ring, key=lambda r: r["slot"])
                             if "frame" in r and r["frame"]["first_symbol"] >= at + length and r["wrong"] == 0), None)
                end = next((e for e in ends if good is not None and e > good), None)
                if good is None or end is None:
                    problems.append(f"fade at symbol {at:.0f}: frame lock held, but no error-free frame after the return")
                else:
                    latency = end - (at + length)
                    notes.append(f"fade at symbol {at:.0f}: frame lock held, first error-free frame after the return "
                                 f"ends {latency:.0f} symbols after it")
                    if latency > limits.reacquire:
                        problems.append(f"fade at symbol {at:.0f}: first error-free frame ends {latency:.0f} symbols "
                                        f"after the return, limit {limits.reacquire}")
            elif again is None:
                problems.append(f"fade at symbol {at:.0f}: no frame lock after the signal returned")
            else:
                latency = symbols_between(back, again, period)
                notes.append(f"fade at symbol {at:.0f}: frame lock again {latency:.0f} symbols after the return")
                if latency > limits.reacquire:
                    problems.append(f"fade at symbol {at:.0f}: frame lock {latency:.0f} symbols after the return, "
                                    f"limit {limits.reacquire}")

    # loss of signal while the carrier is on the air, allowing the report limit after each return and
    # after the end of the stimulus
    excused = [(beat_of(a), beat_of(b) + limits.los * period / 2.0) for a, b in silent]
    excused.append((last_beat, float("inf")))
    previous = 0
    for beat, status, _ in log:
        rising = status & STATUS_LOS and not previous & STATUS_LOS
        previous = status
        if rising and not any(low <= beat <= high for low, high in excused):
            problems.append(f"loss of signal reported at symbol {(2.0 * beat - start) / period:.0f} with the "
                            "carrier on the air")

    # phase steps: a slip flagged on a frame at or after the step, and the interrupt
    for step in report["phase_steps"]:
        at = float(step["at"])
        nearby = [r for r in ring if "frame" in r and r["flags"] & FLAG_SLIP
                  and r["frame"]["first_symbol"] - 128 <= at + r["frame"]["payload_length"] * 2
                  and r["frame"]["first_symbol"] + r["frame"]["payload_length"] * 2 >= at]
        irq = next((b for b, s, r in log if b >= beat_of(at) and r & IRQ_SLIP), None)
        if not nearby or irq is None:
            problems.append(f"phase step of {step['deg']} degrees at symbol {at:.0f}: slip flagged {bool(nearby)}, "
                            f"interrupt {irq is not None}")
        else:
            notes.append(f"phase step of {step['deg']} degrees at symbol {at:.0f}: frame {nearby[0]['frame']['sequence']}"
                         f" flagged SLIP, interrupt after {symbols_between(beat_of(at), irq, period):.0f} symbols")

    # channel changes that make the equalizer diverge: the interrupt, EQ_RESET on the frame of the change and
    # the next, every frame from there to the last EQ_RESET frame flagged or lost, then an error-free frame
    changes = sorted({float(e["at"]) for e in report.get("echoes", []) if "at" in e}) if limits.eq_change else []
    for at in changes:
        irq = next((b for b, s, r in log if b >= beat_of(at) and r & IRQ_EQ_RESET), None)
        starts = sorted(frame_symbols.values())
        first = max((f for f in starts if f <= at), default=None)
        by_start = {f["first_symbol"]: f["sequence"] for f in report["frames"]}
        hit = by_start.get(first)
        flagged = {r["frame"]["sequence"]: r["flags"] for r in ring if "frame" in r}
        if irq is None:
            problems.append(f"channel change at symbol {at:.0f}: no EQ_RESET interrupt")
        else:
            notes.append(f"channel change at symbol {at:.0f}: EQ_RESET interrupt after "
                         f"{symbols_between(beat_of(at), irq, period):.0f} symbols")
        if hit is None:
            problems.append(f"channel change at symbol {at:.0f}: no transmitted frame holds it")
            continue
        reset = [q for q, flags in flagged.items() if flags & FLAG_EQ_RESET and q >= hit]
        last = max(reset, default=hit + 1)
        for sequence in range(hit, max(last, hit + 1) + 1):
            if sequence in flagged and not flagged[sequence] & FLAG_EQ_RESET:
                problems.append(f"channel change at symbol {at:.0f}: frame {sequence} (flags "
                                f"{flagged[sequence]:04x}) not flagged EQ_RESET")
        missing = [q for q in (hit, hit + 1) if q not in flagged]
        notes.append(f"channel change at symbol {at:.0f} in frame {hit} (payload symbol "
                     f"{at - first - len(report['uw']):.0f}): frames {hit} to {last} flagged "
                     f"EQ_RESET or lost, not written: {missing or 'none'}")
        early = [q for q, flags in flagged.items() if flags & FLAG_EQ_RESET and q < hit]
        if early:
            notes.append(f"EQ_RESET on frames before the change: {early}")
        clean = [r for r in ring if "frame" in r and r["frame"]["sequence"] > last and r["wrong"] == 0
                 and not r["flags"] & ~NOT_EXCUSING]
        if not clean:
            problems.append(f"channel change at symbol {at:.0f}: no unflagged error-free frame after frame {last}")
        else:
            good = min(clean, key=lambda r: r["frame"]["sequence"])["frame"]
            latency = frame_symbols.get(good["sequence"] + 1, good["first_symbol"]) - at
            notes.append(f"channel change at symbol {at:.0f}: first unflagged error-free frame {good['sequence']} "
                         f"ends {latency:.0f} symbols after it")
            if limits.reacquire and latency > limits.reacquire:
                problems.append(f"channel change at symbol {at:.0f}: first unflagged error-free frame ends "
                                f"{latency:.0f} symbols after it, limit {limits.reacquire}")

    # frame lock, once reached, held through every phase step (a step corrected in place)
    if limits.hold_lock:
        locked = next((b for b, s, r in log if s & STATUS_FRAME_LOCK), None)
        fell = next((b for b, s, r in log if locked is not None and b > locked and not s & STATUS_FRAME_LOCK), None)
        if locked is None:
            problems.append("frame lock never reached")
        elif fell is not None:
            problems.append(f"frame lock lost at symbol {(2.0 * fell - start) / period:.0f}")
        else:
            notes.append(f"frame lock held from symbol {(2.0 * locked - start) / period:.0f} on")

    # every unflagged frame carries the transmitted payload
    for r in ring:
        if "error" in r:
            # a flagged record is excused wherever it was stamped, as in nzc_frames.py
            if r.get("flags", 0) & ~NOT_EXCUSING:
                notes.append(f"slot {r['slot']} (flags {r['flags']:04x}): {r['error']}")
            else:
                problems.append(f"slot {r['slot']}: {r['error']}")
            continue
        if r["wrong"] and not r["flags"] & ~NOT_EXCUSING:
            problems.append(f"unflagged frame with wrong data: slot {r['slot']} frame {r['frame']['sequence']} "
                            f"(flags {r['flags']:04x}): {r['wrong']} wrong bits")

    # stamps against the unique words' input instants
    low, high = nzc_frames.stamp_window(report)
    stamps = [r for r in ring if "frame" in r and nzc_frames.stamp_checked(r["flags"], not r["wrong"])]
    for r in stamps:
        if not low <= r["offset"] <= high:
            problems.append(f"slot {r['slot']} frame {r['frame']['sequence']} (flags {r['flags']:04x}): timestamp "
                            f"{r['offset']:.1f} samples from the unique word, outside {low:.1f} to {high:.1f}")
    if stamps:
        offsets = [r["offset"] / period for r in stamps]
        notes.append(f"{len(stamps)} stamps checked at {min(offsets):.3f} to {max(offsets):.3f} symbol periods "
                     f"(tolerance {low / period:.3f} to {high / period:.3f})")

    # frames lost while the signal was on the air, between the first and the last record
    written = sorted({r["frame"]["sequence"] for r in ring if "frame" in r})
    lost = []
    if written:
        for sequence in range(written[0], written[-1] + 1):
            first = frame_symbols[sequence]
            end = frame_symbols.get(sequence + 1, first)
            on_air = all(end <= a or first >= b for a, b in silent)
            if sequence not in written and on_air:
                lost.append(sequence)
    allowed = len(silent) + len(report["phase_steps"]) + len(changes)
    notes.append(f"{len(written)} frames written, frames lost on the air: {lost or 'none'}")
    if len(lost) > allowed:
        problems.append(f"{len(lost)} frames lost on the air with {allowed} events")
    return problems, notes


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("rings", help="ring image written by the testbench")
    parser.add_argument("--events", required=True, help="status log written by the testbench")
    parser.add_argument("--out", required=True, help="generator output directory")
    parser.add_argument("--run", required=True)
    parser.add_argument("--los", type=float, default=512, help="loss-of-signal report limit in symbols")
    parser.add_argument("--reacquire", type=float, default=0, help="frame lock limit after a return, 0 to skip")
    parser.add_argument("--unlock", action="store_true", help="a silent interval must report timing unlock")
    parser.add_argument("--hold-lock", action="store_true", help="frame lock, once reached, must never fall")
    parser.add_argument("--eq-change", action="store_true",
                        help="every echo that starts at a symbol must make the equalizer diverge and recover")
    args = parser.parse_args(argv)

    rings = nzc_frames.read_rings(args.rings)
    log = read_events(args.events)
    with open(os.path.join(args.out, f"{args.run}.json")) as handle:
        last_beat = int(json.load(handle)["cycles"])
    status = 0
    for index in sorted(log):
        with open(os.path.join(args.out, f"{args.run}.carrier{index}.json")) as handle:
            report = json.load(handle)
        ring = records(rings.get(index, {"slots": {}})["slots"], report)
        problems, notes = check_carrier(index, report, log[index], ring, args, last_beat)
        for text in notes:
            print(f"events: carrier {index}: {text}")
        for text in problems:
            print(f"events: carrier {index}: FAIL {text}")
        if problems:
            status = 1
    if not log:
        print("events: no carrier watched")
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
