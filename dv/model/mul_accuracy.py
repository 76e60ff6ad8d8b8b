#!/usr/bin/env python3
"""Error of a decrypted MUL output against the float64 product of its inputs.

The case file is the text that snk_model_dump writes for a MUL: a line
"snk_mul SLOTS SQUARE RESCALE", then the slots of input A, of input B and of
the decrypted output, one "re im" pair a line under the labels a, b and output.
"""
import argparse
import sys

import numpy as np

MEAN_LIMIT = 2.0 ** -20
MAX_LIMIT = 2.0 ** -16


def read_case(path):
    with open(path, encoding="ascii") as handle:
        lines = handle.read().split("\n")
    head = lines[0].split()
    if len(head) != 4 or head[0] != "snk_mul":
        raise ValueError(f"{path}: not a MUL case")
    slots = int(head[1])
    case = {"square": bool(int(head[2])), "rescale": bool(int(head[3]))}
    pos = 1
    for name in ("a", "b", "output"):
        label, count = lines[pos].split()
        if label != name or int(count) != slots:
            raise ValueError(f"{path}: expected {name} {slots}, found {label} {count}")
        pairs = np.array([[float(v) for v in line.split()] for line in lines[pos + 1:pos + 1 + slots]])
        if pairs.shape != (slots, 2):
            raise ValueError(f"{path}: short {name} section")
        case[name] = pairs[:, 0] + 1j * pairs[:, 1]
        pos += 1 + slots
    return case


def evaluate(path):
    """Mean and maximum absolute error of the output against the slot-wise product."""
    case = read_case(path)
    expect = case["a"] * case["b"]
    err = np.abs(case["output"] - expect)
    return float(err.mean()), float(err.max())


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("case", help="case file written by the model")
    parser.add_argument("--check", action="store_true",
                        help="fail above 2^-20 mean or 2^-16 maximum error")
    args = parser.parse_args()
    mean, worst = evaluate(args.case)
    print(f"mean abs error {mean:.3e} (2^{np.log2(mean):.2f}), limit 2^-20")
    print(f"max abs error  {worst:.3e} (2^{np.log2(worst):.2f}), limit 2^-16")
    if not args.check:
        return 0
    ok = mean <= MEAN_LIMIT and worst <= MAX_LIMIT
    print("PASS" if ok else "FAIL")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
