#!/usr/bin/env python3
"""Write the case of the antenna enable sweep, in the form of dv/top/make_cases.py.

    dv/top/make_antenna_sweep.py --out dv/tests/cases/e2e_antenna_enable.txt \
        --adc build/e2e_antenna_enable/e2e_antenna_enable.adc --adc-b build/e2e_antenna_enable/e2e_antenna_enable.adc_b
"""

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import make_cases as mc  # noqa: E402

NAME = "antenna_enable"

# Twelve channels, one sweep point each. Both antennas carry every burst, B
# with 6 dB more noise, and B is enabled from the start, so it is warm at the
# bursts. The squelch never opens, as in diversity_noisy. The bursts come two
# periods apart, so that no two writes of the sweep fall on the same word.
# The test bench drains for 60,000 cycles after the last word.
RASTERS = [-470, -390, -310, -230, -150, -70, 10, 90, 170, 250, 330, 410]
CASE = dict(
    seed=7321,
    antennas=True,
    end_period=0,
    tail_periods=20,
    drain_cycles=60000,
    registers=[("SQUELCH_OPEN", 0x3000), ("SQUELCH_CLOSE", 0x2F00)],
    channels=[mc.Channel(number, raster, 2, 25.0, 26.0, "AB", 6.0) for number, raster in enumerate(RASTERS)],
    bursts=[mc.Burst(number, 1, 100 + 2 * number, 1, gain_b_db=0.0) for number in range(len(RASTERS))],
)


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--out", help="write the description here")
    parser.add_argument("--check", help="compare the description with this committed one")
    parser.add_argument("--adc", required=True, help="write antenna A's words here")
    parser.add_argument("--adc-b", required=True, help="write antenna B's words here")
    args = parser.parse_args()

    mc.CASES[NAME] = CASE
    text, raw, raw_b = mc.build(NAME)
    lines = text.split("\n")
    lines[0] = f"# e2e case {NAME}, written by dv/top/make_antenna_sweep.py"
    text = "\n".join(lines)

    os.makedirs(os.path.dirname(os.path.abspath(args.adc)), exist_ok=True)
    with open(args.adc, "wb") as handle:
        handle.write(raw)
    with open(args.adc_b, "wb") as handle:
        handle.write(raw_b)
    if args.out:
        with open(args.out, "w", encoding="utf-8") as handle:
            handle.write(text)
    if args.check:
        with open(args.check, encoding="utf-8") as handle:
            committed = handle.read()
        if committed != text:
            print(f"FAIL: case {NAME} rebuilt differently from {args.check}", file=sys.stderr)
            return 1
    print(f"case {NAME}: {len(raw) // 4} ADC words in {args.adc}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
