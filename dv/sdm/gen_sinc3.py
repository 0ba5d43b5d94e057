#!/usr/bin/env python3
"""Expected sinc filter outputs for the sigma-delta bank testbench.

Reads the bit streams that the modulator models drove (bits_chNN.txt, one
bit per line, line k being the bit of modulator clock edge k) and the
decimations that the testbench asked for (requests.txt), and writes
expected.hex for $readmemh: one line per request, {n[31:0], value[31:0]}.

Request lines are "KIND CH N ORDER OSR START", KIND being S (data filter)
or C (comparator filter), N the index of the newest bit and START the index
of the first bit after the filter's last clear. The value is the sinc^ORDER
output at N of the 0/1 bits from START on, from scipy.signal.lfilter with
zero initial state, minus floor(OSR^ORDER / 2).
"""

import argparse
import os
import sys

import numpy as np
from scipy.signal import lfilter


def sinc_taps(order, osr):
    taps = np.ones(1)
    for _ in range(order):
        taps = np.convolve(taps, np.ones(osr))
    return taps


def read_bits(path):
    with open(path) as handle:
        bits = [int(line) for line in handle if line.strip()]
    if any(bit not in (0, 1) for bit in bits):
        raise ValueError(f"{path}: bits must be 0 or 1")
    return np.array(bits, dtype=np.float64)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("folder", help="test folder with bits and requests")
    args = parser.parse_args()

    requests = []
    with open(os.path.join(args.folder, "requests.txt")) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            if len(fields) != 6 or fields[0] not in ("S", "C"):
                sys.exit(f"requests.txt:{number}: bad line: {line.strip()}")
            kind = fields[0]
            channel, index, order, osr, start = (int(field) for field in fields[1:])
            requests.append((kind, channel, index, order, osr, start))

    bits = {}
    outputs = {}
    lines = []
    for kind, channel, index, order, osr, start in requests:
        if channel not in bits:
            bits[channel] = read_bits(
                os.path.join(args.folder, f"bits_ch{channel:02d}.txt"))
        stream = bits[channel]
        if not 0 <= start <= index < len(stream):
            sys.exit(f"channel {channel}: bits {start} to {index} outside 0..{len(stream) - 1}")

        key = (channel, order, osr, start)
        if key not in outputs:
            filtered = lfilter(sinc_taps(order, osr), [1.0], stream[start:])
            outputs[key] = np.rint(filtered).astype(np.int64)
        value = int(outputs[key][index - start]) - (osr ** order) // 2
        lines.append(f"{index & 0xFFFFFFFF:08x}{value & 0xFFFFFFFF:08x}\n")

    with open(os.path.join(args.folder, "expected.hex"), "w") as handle:
        handle.writelines(lines)
    print(f"gen_sinc3: {len(lines)} expected values in {args.folder}")


if __name__ == "__main__":
    main()
