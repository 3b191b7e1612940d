#!/usr/bin/env python3
"""Write RS test codewords encoded by reedsolo, with injected byte errors."""

import argparse
import random

import reedsolo

PARITY = 6


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--count", type=int, default=64)
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--out", default="dv/tests/cases/rs_vectors.txt")
    args = parser.parse_args()

    rng = random.Random(args.seed)
    codec = reedsolo.RSCodec(PARITY, nsize=255, fcr=0, prim=0x11D, generator=2)
    lines = ["# n, error count, codeword in hex as sent, then position:value of each error"]
    for index in range(args.count):
        k = 1 if index == 0 else 249 if index == 1 else rng.randint(1, 249)
        message = bytes(rng.randrange(256) for _ in range(k))
        codeword = bytes(codec.encode(message))
        n = len(codeword)
        errors = rng.randint(0, 3)
        positions = rng.sample(range(n), errors)
        pairs = " ".join(f"{p}:{rng.randint(1, 255)}" for p in positions)
        lines.append(f"{n} {errors} {codeword.hex()} {pairs}".rstrip())
    with open(args.out, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
