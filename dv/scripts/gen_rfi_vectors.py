#!/usr/bin/env python3
# The vectors are generated at build time into dv/tests/cases and are not committed.
import argparse
import hashlib
import os

import numpy as np

IH_SYNC = 0xE0FAC75A
EH_SYNC = 0xEB0C
RT_DEFAULT = 0x00001000
THR_UNIT = 64
RQ_LIMIT = 7


def beats_to_hex(lanes):
    """Rows of little-endian lanes to 32-digit hex lines, lane 0 in the low bits."""
    raw = np.ascontiguousarray(lanes).view(np.uint8).reshape(-1, 16)
    return [row[::-1].tobytes().hex() for row in raw]


def requantize(x, gain):
    """x times the 4.12 gain, rounded half away from zero and clamped to +-7."""
    product = x.astype(np.int64) * gain
    rounded = np.sign(product) * ((np.abs(product) + 2048) >> 12)
    return np.clip(rounded, -RQ_LIMIT, RQ_LIMIT)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--name", default="numpy_rfi_a")
    parser.add_argument("--ports", type=int, default=4)
    parser.add_argument("--frames", type=int, default=2)
    parser.add_argument("--channels", type=int, default=1024)
    parser.add_argument("--start-ts", type=lambda v: int(v, 0), default=0x0000005100000000)
    parser.add_argument("--fmt", type=int, choices=(0, 1), default=0)
    parser.add_argument("--rq", type=int, choices=(0, 1), default=1)
    parser.add_argument("--detect", type=int, choices=(0, 1), default=1)
    parser.add_argument("--zero", type=int, choices=(0, 1), default=1)
    parser.add_argument("--tone-channels", type=int, default=48)
    parser.add_argument("--out", default="dv/tests/cases")
    args = parser.parse_args()

    ports, frames, chans = args.ports, args.frames, args.channels
    sources, egress = ports, ports
    if args.fmt and args.rq:
        parser.error("rq is defined for 8+8 only")
    tsamp = 8 if args.fmt else 4
    full = 8 if args.fmt else 128  # magnitude of the most negative component
    scale = full / 128.0
    seed = int.from_bytes(hashlib.sha256(args.name.encode()).digest()[:8], "little")
    rng = np.random.default_rng(seed)

    # SAMPLES [port, frame, channel, time, antenna, pol], 8+8
    shape = (ports, frames, chans, tsamp, 8, 2)
    re = np.rint(rng.normal(0.0, 12.0 * scale, shape))
    im = np.rint(rng.normal(0.0, 12.0 * scale, shape))

    # TONES: a complex tone per chosen channel and source, its own phase at every input
    tone_chans = rng.choice(chans, args.tone_channels, replace=False)
    for c in tone_chans:
        for p in rng.choice(sources, rng.integers(1, sources + 1), replace=False):
            amplitude = rng.uniform(30.0, 180.0) * scale
            step = rng.uniform(0.0, 2 * np.pi)
            phase = rng.uniform(0.0, 2 * np.pi, (8, 2))
            angle = phase[None, None, :, :] + step * np.arange(tsamp)[None, :, None, None]
            angle = angle + rng.uniform(0.0, 2 * np.pi, (frames, 1, 1, 1))
            re[p, :, c] += amplitude * np.cos(angle)
            im[p, :, c] += amplitude * np.sin(angle)
    re = np.clip(np.rint(re), -full, full - 1).astype(np.int64)
    im = np.clip(np.rint(im), -full, full - 1).astype(np.int64)

    if args.fmt == 0:
        word = ((im & 0xFF) << 8 | (re & 0xFF)).astype(np.uint16)
        # beat (c, t, h) holds antennas 4h..4h+3, input (a mod 4) * 2 + pol
        chan_beats = word.reshape(ports, frames, chans, tsamp, 2, 8)
        lanes_per_beat = 8
    else:
        word = ((im & 0xF) << 4 | (re & 0xF)).astype(np.uint8)
        # beat (c, t) holds every antenna, input a * 2 + pol
        chan_beats = word.reshape(ports, frames, chans, tsamp, 1, 16)
        lanes_per_beat = 16

    # BLOCK POWER [frame, channel], every source present
    power = (re ** 2 + im ** 2).sum(axis=(3, 4, 5)).sum(axis=0)

    # CHANNEL TABLES: tone channels and as many quiet ones, with thresholds just below or just
    # above the power of frame 0, forced channels and a spread of gains
    n = sources
    others = np.setdiff1d(np.arange(chans), tone_chans)
    quiet = rng.choice(others, args.tone_channels, replace=False)
    gains = [0x0000, 0x0400, 0x0800, 0x0C00, 0x1000, 0x1555, 0x2000, 0x4000, 0xFFFF]
    entry = {}
    for k, c in enumerate(np.concatenate([tone_chans, quiet])):
        step = int(power[0, c]) // (n * THR_UNIT)
        kind = k % 5
        thr = {0: step, 1: step + 1, 2: 0, 3: step, 4: max(step - 3, 1)}[kind]
        force = 1 if kind in (2, 3) and k % 2 == 0 else 0
        gain = gains[k % len(gains)]
        entry[int(c)] = force << 31 | min(thr, 0x7FFF) << 16 | gain

    table_lines = []
    for c, value in sorted(entry.items()):
        tile = (c % 16) % egress
        index = c // (ports // 2)
        table_lines += ["%08x" % tile, "%08x" % index, "%08x" % value]

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, args.name + "_table.hex"), "w") as fh:
        fh.write("\n".join(table_lines) + "\n")

    # INGRESS FRAMES, port-major, header beat first
    lines = []
    for p in range(ports):
        for f in range(frames):
            ts = args.start_ts + f * tsamp
            header = ts | p << 64 | args.fmt << 68 | (chans // 512) << 69 | IH_SYNC << 96
            lines.append("%032x" % header)
            lines.extend(beats_to_hex(chan_beats[p, f].reshape(-1, lanes_per_beat)))
    with open(os.path.join(args.out, args.name + "_ingress.hex"), "w") as fh:
        fh.write("\n".join(lines) + "\n")

    # EGRESS BLOCKS, per egress port in channel order
    mask = (1 << sources) - 1
    lines = []
    flagged = 0
    for e in range(egress):
        for f in range(frames):
            ts = args.start_ts + f * tsamp
            for g in range(chans // 16):
                for j in range(e, 16, egress):
                    c = 16 * g + j
                    value = entry.get(c, RT_DEFAULT)
                    gain, thr, force = value & 0xFFFF, (value >> 16) & 0x7FFF, value >> 31
                    detected = (args.detect and thr != 0 and n != 0
                                and power[f, c] >= thr * n * THR_UNIT)
                    flag = int(bool(detected or force))
                    flagged += flag
                    header = (ts | c << 64 | mask << 80 | (args.rq | args.fmt) << 96
                              | flag << 100 | args.rq << 101 | EH_SYNC << 112)
                    lines.append("%032x" % header)
                    if args.rq:
                        # beat t * S + s: 16 inputs of 4+4, real part in the low nibble
                        qre = requantize(re[:sources, f, c], gain)  # [source, time, ant, pol]
                        qim = requantize(im[:sources, f, c], gain)
                        q = ((qim & 0xF) << 4 | (qre & 0xF)).astype(np.uint8)
                        block = q.transpose(1, 0, 2, 3).reshape(-1, 16)
                    else:
                        cells = chan_beats[:sources, f, c]  # [source, time, half, lanes]
                        block = cells.transpose(1, 0, 2, 3).reshape(-1, lanes_per_beat)
                    if flag and args.zero:
                        block = np.zeros_like(block)
                    lines.extend(beats_to_hex(block))
    with open(os.path.join(args.out, args.name + "_egress.hex"), "w") as fh:
        fh.write("\n".join(lines) + "\n")

    with open(os.path.join(args.out, args.name + ".meta"), "w") as fh:
        fh.write("%d %d %d %d %d %d %x %d %d %d %d\n"
                 % (ports, frames, args.fmt, chans, sources, egress, args.start_ts, args.rq,
                    args.detect, args.zero, len(entry)))
    print("%s: %d table entries, %d flagged blocks" % (args.name, len(entry), flagged))


if __name__ == "__main__":
    main()
