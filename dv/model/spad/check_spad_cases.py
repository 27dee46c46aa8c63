#!/usr/bin/env python3
# ==============================================================================
# check_spad_cases.py : corrected bins of SPAD cases against float64
# ==============================================================================
"""Check the expected beats of SPAD case folders against their raw words.

Every packet's bins are compared with the raw counts of raw.txt: in raw mode
each bin must be its count in UQ16.16, and in the correction modes every bin
with A > h must be within 0.1% or 1/64 count (whichever is larger) of float64
Coates, bins with A <= 0 must read 0 and bins with 0 < A <= h the saturated
code. Raw words of histograms lost at a reset (meta.txt key raw_lost, spans
of start:count in raw.txt) have no beats and are left out. The trailer's class counts and flags are checked the same way. A case
without raw.txt is reported and counted as skipped, never as passed.
"""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from spad_coates import (CORR_SATURATED, COUNT_MAX, MODE_RAW, coates_float,  # noqa: E402
                         guard_bins)
from spad_dump import field  # noqa: E402


def packets(beats):
    index = 0
    while index < len(beats):
        header = beats[index][0]
        if field(header, 0, 4) != 1:
            raise ValueError(f"beat {index} is not a header")
        bins = field(header, 32, 11)
        body = [beats[index + 1 + q][0] for q in range(bins // 8)]
        trailer = beats[index + 1 + bins // 8][0]
        if field(trailer, 0, 4) != 2 or beats[index + 1 + bins // 8][1] != 1:
            raise ValueError(f"beat {index + 1 + bins // 8} is not a trailer with tlast")
        yield index, header, body, trailer
        index += bins // 8 + 2


def check_packet(header, body, trailer, words):
    errors = []
    mode = field(header, 12, 2)
    dead = field(header, 24, 8)
    bins = field(header, 32, 11)
    shots = field(header, 48, 11)
    pregate = field(trailer, 96, 16)
    guard = guard_bins(mode, dead)
    counts = []
    for value in words:
        counts.extend(value >> (16 * lane) & 0xFFFF for lane in range(4))
    if len(counts) != bins + guard:
        return [f"{len(counts)} raw bins for {bins} bins and {guard} guard bins"]
    values = [field(beat, 32 * r, 32) for beat in body for r in range(8)]
    output = counts[guard:]
    classes = {"no_info": 0, "saturated": 0, "negative": 0,
               "full": sum(1 for c in output if c == COUNT_MAX)}
    if mode == MODE_RAW:
        for j, (value, count) in enumerate(zip(values, output)):
            if value != count << 16:
                errors.append(f"bin {j}: {value:08x}, raw count {count}")
    else:
        armed, estimate = coates_float(counts, mode, dead, shots, pregate)
        for j, (value, count) in enumerate(zip(values, output)):
            if armed[j] <= 0:
                classes["no_info"] += 1
                classes["negative"] += int(armed[j] < 0)
                if value != 0:
                    errors.append(f"bin {j}: A = {armed[j]} but {value:08x}")
            elif count >= armed[j]:
                classes["saturated"] += 1
                if value != CORR_SATURATED:
                    errors.append(f"bin {j}: h = {count} >= A = {armed[j]} but {value:08x}")
            else:
                limit = max(1e-3 * estimate[j], 1.0 / 64.0)
                if abs(value / 65536.0 - estimate[j]) > limit:
                    errors.append(f"bin {j}: {value / 65536.0:.6f}, float64 {estimate[j]:.6f}")
    seen = {"no_info": field(trailer, 32, 16), "saturated": field(trailer, 48, 16),
            "negative": field(trailer, 64, 16), "full": field(trailer, 80, 16)}
    if seen != classes:
        errors.append(f"trailer classes {seen}, raw counts give {classes}")
    flags = field(trailer, 16, 8)
    expected_flags = (int(field(header, 64, 16) != 0) << 1
                      | int(classes["no_info"] != 0) << 2 | int(classes["saturated"] != 0) << 3
                      | int(classes["negative"] != 0) << 4 | int(classes["full"] != 0) << 5
                      | int(pregate == COUNT_MAX) << 6)
    if flags & ~1 != expected_flags:
        errors.append(f"flags {flags:02x}, expected {expected_flags:02x} besides SHORT")
    if field(trailer, 128, 32) != field(header, 96, 32) or \
            field(trailer, 8, 4) != field(header, 8, 4):
        errors.append("trailer beam or sequence differs from the header")
    return errors


def check_case(folder):
    folder = Path(folder)
    raw_path = folder / "raw.txt"
    if not raw_path.exists():
        return None
    beats = []
    for line in (folder / "expected.txt").read_text().splitlines():
        data, last = line.split()
        beats.append((int(data, 16), int(last)))
    raw = [line.split() for line in raw_path.read_text().splitlines()]
    # Raw words of histograms lost at a reset have no beats.
    for line in (folder / "meta.txt").read_text().splitlines():
        if line.startswith("raw_lost "):
            for span in reversed(line.split()[1].split(",")):
                start, count = (int(x) for x in span.split(":"))
                del raw[start:start + count]
    position = 0
    errors = []
    for index, header, body, trailer in packets(beats):
        beam = field(header, 8, 4)
        guard = guard_bins(field(header, 12, 2), field(header, 24, 8))
        count = (field(header, 32, 11) + guard) // 4
        words = raw[position:position + count]
        position += count
        if len(words) != count or any(int(w[0]) != beam for w in words) or \
                [int(w[1]) for w in words] != list(range(count)):
            errors.append(f"packet at beat {index}: raw words do not line up")
            break
        for error in check_packet(header, body, trailer, [int(w[2], 16) for w in words]):
            errors.append(f"packet at beat {index} (beam {beam}): {error}")
    if not errors and position != len(raw):
        errors.append(f"{len(raw) - position} raw words left over")
    return errors


def main():
    passed = failed = skipped = 0
    for folder in sys.argv[1:]:
        errors = check_case(folder)
        if errors is None:
            print(f"{Path(folder).name:<32} skipped (no raw.txt)")
            skipped += 1
        elif errors:
            print(f"{Path(folder).name:<32} FAILED")
            for error in errors[:10]:
                print(f"    {error}")
            failed += 1
        else:
            print(f"{Path(folder).name:<32} passed")
            passed += 1
    print(f"{passed} passed, {failed} failed")
    if skipped:
        print(f"{skipped} skipped for want of raw.txt")
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    sys.exit(main())
