#!/usr/bin/env python3
# The vectors are generated at build time into dv/tests/cases and are not committed.
import argparse
import hashlib
import os

import numpy as np

IH_SYNC = 0xE0FAC75A
EH_SYNC = 0xEB0C


def beats_to_hex(lanes):
    """Rows of little-endian lanes to 32-digit hex lines, lane 0 in the low bits."""
    raw = np.ascontiguousarray(lanes).view(np.uint8).reshape(-1, 16)
    return [row[::-1].tobytes().hex() for row in raw]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--name", default="numpy_e2e_a")
    parser.add_argument("--ports", type=int, default=4)
    parser.add_argument("--frames", type=int, default=2)
    parser.add_argument("--fmt", type=int, choices=(0, 1), default=0)
    parser.add_argument("--channels", type=int, default=1024)
    parser.add_argument("--start-ts", type=lambda v: int(v, 0), default=0x0000004200000000)
    parser.add_argument("--out", default="dv/tests/cases")
    args = parser.parse_args()

    ports, frames, chans = args.ports, args.frames, args.channels
    sources, egress = ports, ports
    tsamp = 8 if args.fmt else 4
    seed = int.from_bytes(hashlib.sha256(args.name.encode()).digest()[:8], "little")
    rng = np.random.default_rng(seed)

    # SAMPLES [port, frame, channel, time, antenna, pol]
    shape = (ports, frames, chans, tsamp, 8, 2)
    if args.fmt == 0:
        re = rng.integers(-128, 128, shape)
        im = rng.integers(-128, 128, shape)
        word = ((im & 0xFF) << 8 | (re & 0xFF)).astype(np.uint16)
        # beat (c, t, h) holds antennas 4h..4h+3, input (a mod 4) * 2 + pol
        chan_beats = word.reshape(ports, frames, chans, tsamp, 2, 8)
        lanes_per_beat, dtype = 8, np.uint16
    else:
        re = rng.integers(-8, 8, shape)
        im = rng.integers(-8, 8, shape)
        word = ((im & 0xF) << 4 | (re & 0xF)).astype(np.uint8)
        # beat (c, t) holds every antenna, input a * 2 + pol
        chan_beats = word.reshape(ports, frames, chans, tsamp, 1, 16)
        lanes_per_beat, dtype = 16, np.uint8
    assert chan_beats.shape[3] * chan_beats.shape[4] == 8

    os.makedirs(args.out, exist_ok=True)

    # INGRESS FRAMES, port-major, header beat first
    lines = []
    for p in range(ports):
        for f in range(frames):
            ts = args.start_ts + f * tsamp
            header = ts | p << 64 | args.fmt << 68 | (chans // 512) << 69 | IH_SYNC << 96
            lines.append("%032x" % header)
            lines.extend(beats_to_hex(chan_beats[p, f].reshape(-1, lanes_per_beat).astype(dtype)))
    with open(os.path.join(args.out, args.name + "_ingress.hex"), "w") as fh:
        fh.write("\n".join(lines) + "\n")

    # EGRESS BLOCKS, time-major then source, per egress port in channel order
    mask = (1 << sources) - 1
    lines = []
    for e in range(egress):
        for f in range(frames):
            ts = args.start_ts + f * tsamp
            for g in range(chans // 16):
                for j in range(e, 16, egress):
                    c = 16 * g + j
                    header = (ts | c << 64 | mask << 80 | args.fmt << 96 | 0 << 97 | 0 << 99
                              | EH_SYNC << 112)
                    lines.append("%032x" % header)
                    cells = chan_beats[:sources, f, c]          # [source, time, half, lanes]
                    block = cells.transpose(1, 0, 2, 3)          # [time, source, half, lanes]
                    lines.extend(beats_to_hex(block.reshape(-1, lanes_per_beat).astype(dtype)))
    with open(os.path.join(args.out, args.name + "_egress.hex"), "w") as fh:
        fh.write("\n".join(lines) + "\n")

    with open(os.path.join(args.out, args.name + ".meta"), "w") as fh:
        fh.write("%d %d %d %d %d %d %x\n" % (ports, frames, args.fmt, chans, sources, egress,
                                             args.start_ts))


if __name__ == "__main__":
    main()
