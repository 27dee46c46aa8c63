#!/usr/bin/env python3
# ==============================================================================
# spad_dump.py : readable listing of SPAD histogram beats
# ==============================================================================
"""Print the headers and trailers of an expected.txt (or of any file of beats
in its format), one line each, with the bins of each packet summed."""

import sys


def field(value, low, width):
    return value >> low & ((1 << width) - 1)


def describe(data):
    kind = field(data, 0, 4)
    if kind == 1 and field(data, 4, 4) == 1:
        return (f"HEADER  beam {field(data, 8, 4):2} mode {field(data, 12, 2)} "
                f"shift {field(data, 16, 3)} dead {field(data, 24, 8):3} "
                f"bins {field(data, 32, 11):4} shots {field(data, 48, 11):4} "
                f"dropped {field(data, 64, 16)} gate {field(data, 80, 16)} "
                f"seq {field(data, 96, 32)} tod {field(data, 128, 64):x}")
    if kind == 2 and field(data, 4, 4) == 1:
        return (f"TRAILER beam {field(data, 8, 4):2} flags {field(data, 16, 8):02x} "
                f"no_info {field(data, 32, 16)} saturated {field(data, 48, 16)} "
                f"negative {field(data, 64, 16)} full {field(data, 80, 16)} "
                f"pregate {field(data, 96, 16)} seq {field(data, 128, 32)}")
    return None


def main():
    for path in sys.argv[1:]:
        total = 0.0
        for index, line in enumerate(open(path)):
            data = int(line.split()[0], 16)
            text = describe(data)
            if text is None:
                total += sum(field(data, 32 * r, 32) / 65536.0 for r in range(8)
                             if field(data, 32 * r, 32) != 0xFFFF_FFFF)
                continue
            if text.startswith("TRAILER"):
                text += f"  sum {total:.3f}"
                total = 0.0
            print(f"{index:6} {text}")


if __name__ == "__main__":
    main()
