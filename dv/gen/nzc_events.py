#!/usr/bin/env python3
"""Check a top-level run's channel events against the generator's fades, phase steps and frequency steps."""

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
FLAG_DISC = 1 << 0
# saturation and input overrange mark a frame but do not excuse wrong data
NOT_EXCUSING = (1 << 1) | (1 << 11)
SAMPLE_RATE = 900e6
# symbol centres of a job and of a slip window of nzc_carrier (Carrier stage, Cycle slips)
JOB_CENTRES = 256
SLIP_WINDOW = 128
JOB_CYCLES = 576
CLOCK_HZ = 450e6


def read_events(path):
    events = {}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) == 8 and fields[0] == "beat":
                beat, carrier = int(fields[1]), int(fields[3])
                events.setdefault(carrier, []).append((beat, int(fields[5], 16), int(fields[7], 16)))
    return events


def read_jobs(path):
    """Stream gaps and the stamp of every job's position 0, per carrier, from the status log."""
    jobs = {}
    gaps = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) == 3 and fields[0] == "gap":
                gaps.append((int(fields[1]), int(fields[2])))
            elif len(fields) == 9 and fields[0] == "job":
                jobs.setdefault(int(fields[2]), []).append(
                    {"seq": int(fields[4]), "disc": int(fields[6]), "stamp": int(fields[8])})
    return jobs, gaps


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


def job_centres(jobs, report, ring):
    """The transmitted symbol at symbol centre 0 of every data job. A job stamp and a record stamp share their
    constant delays, so the median offset of the records from their unique words is taken off."""
    offsets = sorted(r["offset"] for r in ring if "offset" in r)
    if not jobs or not offsets:
        return []
    delay = offsets[len(offsets) // 2]
    period = report["symbol_period_samples"]
    return [dict(job, centre=(job["stamp"] - delay - report["start_sample"]) / period + 0.5) for job in jobs]


def locate(centres, symbol):
    """The job, the slip window and the symbols into that window of a transmitted symbol."""
    job = next((j for j in reversed(centres) if j["centre"] <= symbol), None)
    if job is None or symbol - job["centre"] >= JOB_CENTRES + 8:
        return None
    window = min(int((symbol - job["centre"]) // SLIP_WINDOW), JOB_CENTRES // SLIP_WINDOW - 1)
    return job, window, symbol - job["centre"] - SLIP_WINDOW * window


def window_text(place):
    job, window, into = place
    first = job["centre"] + SLIP_WINDOW * window
    return (f"job {job['seq']} slip window {window} (symbols {first:.1f} to {first + SLIP_WINDOW - 1:.1f}), "
            f"{into:.1f} symbols into it")


def known_spans(report):
    spans = []
    for frame in report["frames"]:
        first = frame["first_symbol"]
        spans.append((first, first + len(report["uw"])))
        spans.extend((first + at, first + at + len(report["pilot"])) for at in frame["pilot_offsets"])
    return spans


def check_carrier(index, report, log, ring, limits, last_beat, jobs=(), gaps=()):
    problems = []
    notes = []
    period = report["symbol_period_samples"]
    start = report["start_sample"]
    frame_symbols = {f["sequence"]: f["first_symbol"] for f in report["frames"]}

    def beat_of(symbol):
        return (start + symbol * period) / 2.0

    def reacquisition(what, at, length):
        # frame lock again within the limit of the signal's return, or with the flywheel holding it, the first
        # error-free frame after the return ending within the limit
        fall, back = beat_of(at), beat_of(at + length)
        seen = [(b, s, r) for b, s, r in log if b >= fall]
        if last_beat < back + limits.reacquire * period / 2.0:
            problems.append(f"reacquire: {what} at symbol {at:.0f}: the stimulus ends before the reacquisition limit")
            return
        lost = next((b for b, s, r in seen if not s & STATUS_FRAME_LOCK), None)
        again = next((b for b, s, r in seen if b >= back and s & STATUS_FRAME_LOCK and lost is not None and b > lost),
                     None)
        if lost is None:
            ends = sorted(f["first_symbol"] for f in report["frames"])
            good = next((r["frame"]["first_symbol"] for r in sorted(ring, key=lambda r: r["slot"])
                         if "frame" in r and r["frame"]["first_symbol"] >= at + length and r["wrong"] == 0), None)
            end = next((e for e in ends if good is not None and e > good), None)
            if good is None or end is None:
                problems.append(f"reacquire: {what} at symbol {at:.0f}: frame lock held, but no error-free frame after the return")
            else:
                latency = end - (at + length)
                notes.append(f"{what} at symbol {at:.0f}: frame lock held, first error-free frame after the return "
                             f"ends {latency:.0f} symbols after it")
                if latency > limits.reacquire:
                    problems.append(f"reacquire: {what} at symbol {at:.0f}: first error-free frame ends {latency:.0f} symbols "
                                    f"after the return, limit {limits.reacquire}")
        elif again is None:
            problems.append(f"reacquire: {what} at symbol {at:.0f}: no frame lock after the signal returned")
        else:
            latency = symbols_between(back, again, period)
            notes.append(f"{what} at symbol {at:.0f}: frame lock again {latency:.0f} symbols after the return")
            if latency > limits.reacquire:
                problems.append(f"reacquire: {what} at symbol {at:.0f}: frame lock {latency:.0f} symbols after the return, "
                                f"limit {limits.reacquire}")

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
            problems.append(f"los: fade at symbol {at:.0f}: loss of signal never reported")
        else:
            latency = symbols_between(fall, los, period)
            notes.append(f"fade at symbol {at:.0f}: loss of signal reported after {latency:.0f} symbols")
            if latency > limits.los:
                problems.append(f"los: fade at symbol {at:.0f}: loss of signal after {latency:.0f} symbols, limit {limits.los}")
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
                    f"unlock: fade at symbol {at:.0f}: timing unlock interrupt {unlock is not None}, status low "
                    f"{status_low}, frame flagged {flagged}"
                )
            else:
                notes.append(f"fade at symbol {at:.0f}: timing unlock reported after "
                             f"{symbols_between(fall, unlock, period):.0f} symbols, frame flagged")
        if limits.reacquire:
            reacquisition("fade", at, length)

    # loss of signal while the carrier is on the air, allowing the report limit after each return and
    # after the end of the stimulus
    excused = [(beat_of(a), beat_of(b) + limits.los * period / 2.0) for a, b in silent]
    excused.append((last_beat, float("inf")))
    previous = 0
    for beat, status, _ in log:
        rising = status & STATUS_LOS and not previous & STATUS_LOS
        previous = status
        if rising and not any(low <= beat <= high for low, high in excused):
            problems.append(f"los: loss of signal reported at symbol {(2.0 * beat - start) / period:.0f} with the "
                            "carrier on the air")

    def near_step(r, at):
        return (r["frame"]["first_symbol"] - 128 <= at + r["frame"]["payload_length"] * 2
                and r["frame"]["first_symbol"] + r["frame"]["payload_length"] * 2 >= at)

    # phase steps: a slip flagged on a frame at or after the step, and the interrupt
    for step in report["phase_steps"]:
        at = float(step["at"])
        nearby = [r for r in ring if "frame" in r and r["flags"] & FLAG_SLIP and near_step(r, at)]
        irq = next((b for b, s, r in log if b >= beat_of(at) and r & IRQ_SLIP), None)
        if not nearby or irq is None:
            problems.append(f"slip: phase step of {step['deg']} degrees at symbol {at:.0f}: slip flagged {bool(nearby)}, "
                            f"interrupt {irq is not None}")
        else:
            notes.append(f"phase step of {step['deg']} degrees at symbol {at:.0f}: frame {nearby[0]['frame']['sequence']}"
                         f" flagged SLIP, interrupt after {symbols_between(beat_of(at), irq, period):.0f} symbols")

    # where each step falls against the slip windows of nzc_carrier, and the placement the run was written for
    centres = job_centres(jobs, report, ring)
    steps = [float(step["at"]) for step in report["phase_steps"]]
    places = [locate(centres, at) for at in steps]
    for step, at, place in zip(report["phase_steps"], steps, places):
        if place is not None:
            notes.append(f"phase step of {step['deg']} degrees at symbol {at:.0f}: {window_text(place)}")
        elif centres:
            problems.append(f"slip: phase step at symbol {at:.0f}: no logged job holds it")
    if (limits.last_step_at or limits.one_window is not None) and not centres:
        problems.append("slip: no job stamps or records to place the phase steps against the slip windows")
    elif limits.last_step_at and steps and places[steps.index(max(steps))] is not None:
        first, last = limits.last_step_at
        into = places[steps.index(max(steps))][2]
        if not first <= into <= last:
            problems.append(f"slip: last phase step {into:.1f} symbols into its slip window, not {first:.0f} to {last:.0f}")
    elif limits.one_window is not None and steps and None not in places:
        windows = {(place[0]["seq"], place[1]) for place in places}
        last = places[steps.index(max(steps))]
        end = last[0]["centre"] + SLIP_WINDOW * (last[1] + 1)
        inside = [span for span in known_spans(report) if span[0] < end and span[1] > min(steps)]
        if len(windows) != 1 or end - max(steps) < limits.one_window:
            problems.append(f"slip: phase steps not in one slip window with {limits.one_window:.0f} symbols after the last")
        elif inside:
            problems.append(f"slip: known symbols {inside[0][0]} to {inside[0][1] - 1} between the first step and the end "
                            "of its slip window")
        else:
            notes.append(f"phase steps in one slip window, {end - max(steps):.1f} symbols after the last, no unique "
                         "word or pilot between")

    # every slip cause carried by a frame flagged SLIP. The job that reports a slip ends at least one job
    # duration (JOB_CYCLES) before the poll sees it, so the frame must have been opened by then, and it must
    # still have been open, closing unique word included, within three jobs before the poll
    if limits.slip_carried:
        flagged = [r["frame"] for r in ring if "frame" in r and r["flags"] & FLAG_SLIP]
        job_span = JOB_CYCLES * report["symbol_rate"] / CLOCK_HZ
        for beat, _, irq in log:
            if not irq & IRQ_SLIP:
                continue
            seen_at = (2.0 * beat - start) / period
            carried = [f for f in flagged if f["first_symbol"] + len(report["uw"]) <= seen_at - job_span and
                       frame_symbols.get(f["sequence"] + 1, f["first_symbol"]) + len(report["uw"])
                       >= seen_at - 3 * JOB_CENTRES]
            if not carried:
                problems.append(f"slip: SLIP cause at symbol {seen_at:.0f} that no frame flagged SLIP carries")
            else:
                notes.append(f"SLIP cause at symbol {seen_at:.0f}, frame {carried[-1]['sequence']} flagged SLIP")

    # stream gaps: the frame the gap fell in flagged DISC, and reacquisition after it
    frames_by_start = sorted(report["frames"], key=lambda f: f["first_symbol"])
    for beat, length in gaps:
        at = (2.0 * beat - start) / period
        span = 2.0 * length / period
        hit = next((f for f in reversed(frames_by_start) if f["first_symbol"] <= at), None)
        place = locate(centres, at)
        text = f"stream gap of {length} beats at symbol {at:.0f} ({span:.1f} symbols)"
        if hit is not None:
            text += f", frame {hit['sequence']} payload symbol {at - hit['first_symbol'] - len(report['uw']):.0f}"
        notes.append(text + (f", {window_text(place)}" if place else ""))
        after = next((j for j in centres if j["disc"] and j["centre"] > at), None)
        before = [j for j in centres if j["centre"] < at and not j["disc"]]
        if after is not None and len(before) > 2:
            spacing = sorted(b["stamp"] - a["stamp"] for a, b in zip(before[-9:], before[-8:]))
            skip = after["stamp"] - before[-1]["stamp"] - spacing[len(spacing) // 2]
            turn = (360.0 * report["offset"] * skip / SAMPLE_RATE + 180.0) % 360.0 - 180.0
            notes.append(f"stream gap at symbol {at:.0f}: job {after['seq']} resumes {skip / period:.2f} symbols "
                         f"later than a continuous stream, a carrier phase jump of {turn:.1f} degrees; its slip "
                         f"window 0 covers symbols {after['centre']:.1f} to {after['centre'] + SLIP_WINDOW - 1:.1f}")
        written = [r for r in ring if "frame" in r and hit is not None and r["frame"]["sequence"] == hit["sequence"]]
        if hit is None or not written:
            problems.append(f"disc: {text}: the frame it fell in was not written")
        elif not written[0]["flags"] & FLAG_DISC:
            problems.append(f"disc: {text}: frame {hit['sequence']} (flags {written[0]['flags']:04x}) not flagged DISC")
        if limits.reacquire:
            reacquisition("stream gap", at, span)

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
            problems.append(f"eq: channel change at symbol {at:.0f}: no EQ_RESET interrupt")
        else:
            notes.append(f"channel change at symbol {at:.0f}: EQ_RESET interrupt after "
                         f"{symbols_between(beat_of(at), irq, period):.0f} symbols")
        if hit is None:
            problems.append(f"eq: channel change at symbol {at:.0f}: no transmitted frame holds it")
            continue
        reset = [q for q, flags in flagged.items() if flags & FLAG_EQ_RESET and q >= hit]
        last = max(reset, default=hit + 1)
        for sequence in range(hit, max(last, hit + 1) + 1):
            if sequence in flagged and not flagged[sequence] & FLAG_EQ_RESET:
                problems.append(f"eq: channel change at symbol {at:.0f}: frame {sequence} (flags "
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
            problems.append(f"eq: channel change at symbol {at:.0f}: no unflagged error-free frame after frame {last}")
        else:
            good = min(clean, key=lambda r: r["frame"]["sequence"])["frame"]
            latency = frame_symbols.get(good["sequence"] + 1, good["first_symbol"]) - at
            notes.append(f"channel change at symbol {at:.0f}: first unflagged error-free frame {good['sequence']} "
                         f"ends {latency:.0f} symbols after it")
            if limits.reacquire and latency > limits.reacquire:
                problems.append(f"eq: channel change at symbol {at:.0f}: first unflagged error-free frame ends "
                                f"{latency:.0f} symbols after it, limit {limits.reacquire}")

    # frame lock, once reached, held through every phase step (a step corrected in place)
    if limits.hold_lock:
        locked = next((b for b, s, r in log if s & STATUS_FRAME_LOCK), None)
        fell = next((b for b, s, r in log if locked is not None and b > locked and not s & STATUS_FRAME_LOCK), None)
        if locked is None:
            problems.append("lock: frame lock never reached")
        elif fell is not None:
            problems.append(f"lock: frame lock lost at symbol {(2.0 * fell - start) / period:.0f}")
        else:
            notes.append(f"frame lock held from symbol {(2.0 * locked - start) / period:.0f} on")

    # every unflagged frame carries the transmitted payload
    for r in ring:
        if "error" in r:
            # a flagged record is excused wherever it was stamped, unless its flags leave the stamp bounded
            if not r.get("flags", 0) & ~NOT_EXCUSING:
                problems.append(f"record: slot {r['slot']}: {r['error']}")
            elif nzc_frames.stamp_checked(r["flags"]):
                problems.append(f"stamp: slot {r['slot']} (flags {r['flags']:04x}): {r['error']}")
            else:
                notes.append(f"slot {r['slot']} (flags {r['flags']:04x}): {r['error']}")
            continue
        if r["wrong"] and not r["flags"] & ~NOT_EXCUSING:
            problems.append(f"unflagged: unflagged frame with wrong data: slot {r['slot']} frame {r['frame']['sequence']} "
                            f"(flags {r['flags']:04x}): {r['wrong']} wrong bits")

    # stamps against the unique words' input instants
    low, high = nzc_frames.stamp_window(report)
    stamps = [r for r in ring if "frame" in r and nzc_frames.stamp_checked(r["flags"])]
    for r in stamps:
        if not low <= r["offset"] <= high:
            problems.append(f"stamp: slot {r['slot']} frame {r['frame']['sequence']} (flags {r['flags']:04x}): timestamp "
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
    frequency_steps = report.get("frequency_steps", [])
    allowed = len(silent) + len(report["phase_steps"]) + len(frequency_steps) + len(changes) + len(gaps)
    notes.append(f"{len(written)} frames written, frames lost on the air: {lost or 'none'}")

    def frame_of(at):
        return next((f["sequence"] for f in reversed(frames_by_start) if f["first_symbol"] <= at), None)

    # frequency steps: from the frame holding the step to the last record, at most one frame lost or with
    # wrong data per step, so a carrier that never follows the new frequency fails
    wrong = {r["frame"]["sequence"] for r in ring if "frame" in r and r["wrong"]}
    for step in frequency_steps:
        at = float(step["at"])
        hit = frame_of(at)
        if hit is None or not written or written[-1] < hit:
            problems.append(f"frequency step of {step['fraction']} at symbol {at:.0f}: no frame written after it")
            continue
        damaged = [q for q in range(hit, written[-1] + 1) if q in lost or q in wrong]
        notes.append(f"frequency step of {step['fraction']} at symbol {at:.0f} in frame {hit}: frames lost or "
                     f"with wrong data from there: {damaged or 'none'}")
        if len(damaged) > 1:
            problems.append(f"frequency step of {step['fraction']} at symbol {at:.0f}: {len(damaged)} frames lost "
                            "or with wrong data after it")
    # phase steps: from the frame holding the step up to the frame of the next event, at most one frame lost
    # on the air or with more wrong bits than the carrier's Es/N0 explains per step in that frame, so a step
    # that is corrected late fails even where every damaged frame is flagged
    width = nzc_frames.BITS_PER_SYMBOL[report["modulation"]]
    damaged_data = {r["frame"]["sequence"] for r in ring if "frame" in r and
                    r["wrong"] > width * nzc_frames.channel_limit(report, r["frame"]["payload_length"])}
    others = ([float(step["at"]) for step in frequency_steps] + [a for a, _ in silent] + list(changes) +
              [(2.0 * beat - start) / period for beat, _ in gaps])
    step_frames = [frame_of(float(step["at"])) for step in report["phase_steps"]]
    for hit in sorted({f for f in step_frames if f is not None}):
        if not written or written[-1] < hit:
            problems.append(f"step: phase step in frame {hit}: no frame written after it")
            continue
        later = [f for f in map(frame_of, others) if f is not None and f > hit]
        later += [f for f in step_frames if f is not None and f > hit]
        end = min(later, default=written[-1] + 1)
        damaged = [q for q in range(hit, end) if q in lost or q in damaged_data]
        count = step_frames.count(hit)
        notes.append(f"phase step in frame {hit}: frames lost or with wrong data up to frame {end}: "
                     f"{damaged or 'none'}")
        if len(damaged) > count:
            problems.append(f"step: phase step in frame {hit}: {len(damaged)} frames lost or with wrong data "
                            f"before frame {end}, {count} allowed")
    if len(lost) > allowed:
        problems.append(f"lost: {len(lost)} frames lost on the air with {allowed} events")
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
    parser.add_argument("--slip-carried", action="store_true",
                        help="every SLIP cause carried by a frame flagged SLIP")
    parser.add_argument("--last-step-at", type=float, nargs=2, metavar=("FIRST", "LAST"),
                        help="the last phase step lies FIRST to LAST symbols into its slip window")
    parser.add_argument("--one-window", type=float, metavar="TAIL",
                        help="every phase step in one slip window, the last TAIL symbols or more before its end, "
                             "with no unique word or pilot from the first step on")
    args = parser.parse_args(argv)

    rings = nzc_frames.read_rings(args.rings)
    log = read_events(args.events)
    jobs, gaps = read_jobs(args.events)
    with open(os.path.join(args.out, f"{args.run}.json")) as handle:
        last_beat = int(json.load(handle)["cycles"])
    status = 0
    for index in sorted(log):
        with open(os.path.join(args.out, f"{args.run}.carrier{index}.json")) as handle:
            report = json.load(handle)
        ring = records(rings.get(index, {"slots": {}})["slots"], report)
        problems, notes = check_carrier(index, report, log[index], ring, args, last_beat, jobs.get(index, []), gaps)
        for text in notes:
            print(f"events: carrier {index}: {text}")
        for text in problems:
            print(f"events: carrier {index}: FAIL {text}")
        if problems:
            status = 1
    if not log:
        print("events: FAIL watch: no carrier watched")
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
