#!/usr/bin/env python3
"""Stimulus and expected line paths for the csd_path unit test, written from design.rst."""

import argparse
import random

D_MAX = 63
W_MAX = 256
# Largest step of r between two fine rows at a block sample that keeps the
# lines between them flagged
PATH_NEAR = 2


def base_path(r, width):
    """Base path commands of a fused row, 1 for MR."""
    cmds = [1] * r[0]
    for x in range(1, width):
        cmds.append(0)
        cmds.extend([1] * (r[x] - r[x - 1]))
    cmds.extend([1] * (width - 1 - r[width - 1]))
    assert len(cmds) == 2 * width - 2
    return cmds


def interpolate(cmds_a, cmds_b, a):
    """Rounded path between two bases at a quarters, with the exact path tracked."""
    la = lb = lr = 0
    out = []
    for t in range(len(cmds_a)):
        la += 1 - cmds_a[t]
        lb += 1 - cmds_b[t]
        exact = (4 - a) * la + a * lb
        e = exact - 4 * lr
        if e >= 2:
            out.append(0)
            lr += 1
        else:
            out.append(1)
        assert abs(exact - 4 * lr) <= 2
    return out


def near_flags(r_a, r_b, f_a, f_b):
    """Flags of an interpolated line: both rows flagged and near at the block sample."""
    out = []
    for x in range(len(r_a)):
        s = min(4 * (x >> 2) + 2, len(r_a) - 1)
        out.append(f_a[x] & f_b[x] & int(abs(r_a[s] - r_b[s]) <= PATH_NEAR))
    return out


def line_path(y, bases, flags, fused, rows):
    """Commands and flags of line y."""
    if y < 2:
        return bases[0], flags[0]
    if y >= 4 * (rows - 1) + 2:
        return bases[rows - 1], flags[rows - 1]
    j = (y - 2) >> 2
    a = (y - 2) & 3
    if a == 0:
        return bases[j], flags[j]
    cmds = interpolate(bases[j], bases[j + 1], a)
    return cmds, near_flags(fused[j], fused[j + 1], flags[j], flags[j + 1])


def pack(bits, words):
    out = []
    for w in range(words):
        value = 0
        for i in range(32):
            t = 32 * w + i
            if t < len(bits) and bits[t]:
                value |= 1 << i
        out.append(value)
    return out


def random_row(rng, width, style, prev=None):
    if style == "follow":
        # The row before moved by a few pixels in stretches, some within the
        # near limit and some past it
        if prev is None:
            return random_row(rng, width, "walk")
        r = []
        step = 0
        for x in range(width):
            if x % 8 == 0 and rng.random() < 0.3:
                step = rng.choice([-4, -3, -2, -1, 0, 0, 1, 2, 3, 4, 12])
            r.append(max(r[-1] if r else 0, min(width - 1, max(0, prev[x] + step))))
        return r
    if style == "zero":
        return [0] * width
    if style == "full":
        return [width - 1] * width
    if style == "ident":
        return list(range(width))
    if style in ("stairs_head", "stairs_tail"):
        # A word or more per pixel at one end of the row, so that the builder
        # writes a ring word every cycle there
        n = rng.randrange(1, width // 32 + 2)
        steps = [rng.randrange(32, 48) for _ in range(n)]
        r = []
        cur = 0
        for x in range(width):
            k = x if style == "stairs_head" else x - (width - n)
            if 0 <= k < n:
                cur = min(cur + steps[k], width - 1)
            r.append(cur)
        return r
    if style == "jump":
        cut = rng.randrange(width)
        high = rng.randrange(width)
        return [0 if x < cut else high for x in range(width)]
    r = []
    cur = rng.randrange(width // 2)
    for _ in range(width):
        roll = rng.random()
        if roll < 0.05:
            cur += rng.randrange(40)
        elif roll < 0.55:
            cur += 1
        elif roll < 0.8:
            cur += rng.randrange(3)
        cur = min(cur, width - 1)
        r.append(cur)
    return r


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    # frame list: (width, height, eof lines or None, rows sent before a reset in
    # mid-frame or None, lines of the next frame the renderer passes before this
    # cut frame's end comes, or None)
    frames = [
        (W_MAX, 128, None, None),
        (64, 48, 37, None),
        (96, 32, 32, None),
        (128, 64, None, 7),
        (32, 16, None, None),
        (128, 64, 50, None),
        (64, 48, None, None),
        # Frames cut by missing lines, with no complete block-row (1, 5, 15
        # lines) or one (16, 17, 31), each followed by whole frames
        (64, 64, 1, None),
        (96, 48, None, None),
        (64, 64, 5, None),
        (64, 32, None, None),
        (96, 48, None, None),
        (64, 32, 15, None),
        (128, 48, None, None),
        (96, 64, 16, None),
        (64, 32, None, None),
        (64, 64, 17, None),
        (96, 48, None, None),
        (128, 64, 31, None),
        (64, 32, None, None),
        (64, 48, None, None),
        # Cut frames whose end and bases come only once the renderer has left all
        # their lines late and waits on the next frame, as at the top level, where
        # a cut frame's end comes with the next start of frame. The renderer then
        # waits on line 0 of the next frame, or leaves its first two lines late too,
        # so that the hold is one frame ahead of the build.
        (96, 64, 16, None, 0),
        (64, 48, None, None),
        (64, 64, 17, None, 2),
        (96, 32, None, None),
        (64, 48, 5, None, 0),
        (128, 64, None, None),
        (128, 64, 31, None, 0),
        (64, 32, None, None),
        (64, 64, 15, None, 2),
        (96, 48, None, None),
        (64, 64, 16, None, 2),
        (64, 48, None, None),
        (96, 48, None, None),
        # Frames closed early in a burst, each started at once after the one
        # before, so that many are in flight: a frame of 30 lines and ten of one
        # line, then whole frames, then short frames of mixed sizes between frames
        # with one complete block-row
        (64, 64, 30, None),
        *[(64, 64, 1, None, None, True)] * 10,
        (96, 48, None, None, None, True),
        (64, 32, None, None, None, True),
        (64, 64, 20, None),
        (96, 64, 3, None, None, True),
        (64, 64, 16, None, None, True),
        (64, 64, 1, None, None, True),
        (128, 64, 5, None, None, True),
        (64, 64, 15, None, None, True),
        (64, 64, 17, None, None, True),
        (96, 64, 2, None, None, True),
        (64, 64, 1, None, None, True),
        (64, 64, 31, None, None, True),
        *[(64, 64, 1 + n % 3, None, None, True) for n in range(12)],
        (64, 48, None, None, None, True),
        (96, 48, None, None),
        # Two frames of one line whose ends come apart, as when each is closed by
        # the next tuser[0]. The renderer rests past the end of the first one
        # until the next whole frame has interval 0, whose mark has the parity
        # of the frame where the hold rests.
        (64, 48, None, None),
        (64, 64, 1, None),
        (64, 64, 1, None, None, False, 3000),
        (96, 48, None, None),
        (64, 32, None, None),
    ]

    script = []
    expect_mon = []
    expect_lines = []
    parity = 1
    done = 0
    cum_lines = 0
    # Parameter set slots as csd_in gives them: the first slot after the
    # previous frame's that neither it nor the last two frames with a complete
    # block-row hold
    pset = 0
    work_psets = []
    # Script of a cut frame held back until the renderer is on the next frame
    held = None
    for entry in frames:
        width, height, eof_lines, reset_after = entry[:4]
        next_late = entry[4] if len(entry) > 4 else None
        burst = len(entry) > 5 and entry[5]
        rest = entry[6] if len(entry) > 6 else 0
        parity ^= 1
        pset = next(
            (pset + step) % 4 for step in (1, 2, 3) if (pset + step) % 4 not in work_psets
        )
        lines = eof_lines if eof_lines is not None else height
        rows = 4 * (lines // 16) if eof_lines is not None else height // 4
        words = (2 * width - 2 + 31) // 32
        if reset_after is not None:
            # Nothing of this frame is checked; the frame after the reset has parity 0
            script.append(f"D {done}")
            script.append(f"P {pset} {width} {height}")
            script.append("I")
            for j in range(reset_after):
                r = random_row(rng, width, "walk")
                script.append(f"R {parity} {pset} {j} {width} {rng.randrange(80)} 0")
                for x in range(width):
                    script.append(f"{r[x]:x} 1")
            script.append(f"Z {rng.randrange(10, 2000)}")
            parity = 1
            pset = 0
            work_psets = []
            continue
        if done >= 2 and not burst:
            script.append(f"D {done - 1}")
        done += 1
        script.append(f"P {pset} {width} {height}")
        # Lines the renderer passes without reading them: every line of a frame
        # without paths or of a held-back cut frame, and the first lines of the
        # frame after a held-back one
        if rows == 0 or next_late is not None:
            late = lines
        elif held is not None:
            late = held[1]
        else:
            late = 0
        script.append(f"H {parity} {lines} {words} {int(rows > 0)} {late} {rest}")
        body = []
        if rest:
            # The frame before is finished before this frame's end comes
            body.append(f"W {done - 2} 0")
        if held is not None:
            # The renderer has reached line late of this frame before the held-back
            # frame's end and bases come; its line paths are all built before this
            # frame's first base comes
            body.append(f"W {done - 1} {held[1]}")
            body.extend(held[0])
            body.append(f"M {held[2]}")
            held = None
        # Every frame ends with one frame end. A cut frame's end comes with the
        # next frame's start, before its bases; a whole frame's comes after its
        # last line, which may be before or after any of its first bases.
        eof_before = 0 if eof_lines is not None else rng.randrange(rows)
        if rows == 0 or eof_before == 0:
            body.append(f"E {parity} {pset} {lines}")
        bases = []
        flags = []
        fused = []
        styles = ["walk"] * 6 + ["follow"] * 6 + ["zero", "full", "ident", "jump", "stairs_head", "stairs_tail"]
        for j in range(rows):
            r = random_row(rng, width, rng.choice(styles), fused[-1] if fused else None)
            f = [rng.randrange(2) if rng.random() < 0.5 else 1 for _ in range(width)]
            bases.append(base_path(r, width))
            flags.append(f)
            fused.append(r)
            if j == eof_before and j > 0:
                body.append(f"E {parity} {pset} {lines}")
            body.append(f"R {parity} {pset} {j} {width} {rng.randrange(80)} {int(j == rows - 1)}")
            for x in range(width):
                body.append(f"{r[x]:x} {f[x]}")
        # A frame without a complete block-row has no line path. Lines passed by
        # the renderer are built all the same but never read.
        for y in range(lines if rows > 0 else 0):
            cmds, fl = line_path(y, bases, flags, fused, rows)
            cw = pack(cmds, words)
            fw = pack(fl, words)
            for i in range(words):
                expect_mon.append(f"{parity} {y:x} {i:x} {int(i == words - 1)} {cw[i]:08x}")
                if y >= late:
                    expect_lines.append(f"{parity} {y:x} {i:x} {cw[i]:08x} {fw[i]:08x}")
        cum_lines += lines if rows > 0 else 0
        if lines >= 16:
            work_psets = ([pset] + work_psets)[:2]
        if next_late is not None:
            held = (body, next_late, cum_lines)
        else:
            script.extend(body)
    assert held is None
    script.append(f"D {done}")
    script.append("X")

    with open(f"{args.out}/path_script.txt", "w") as fh:
        fh.write("\n".join(script) + "\n")
    with open(f"{args.out}/path_mon.txt", "w") as fh:
        fh.write("\n".join(expect_mon) + "\n")
    with open(f"{args.out}/path_lines.txt", "w") as fh:
        fh.write("\n".join(expect_lines) + "\n")


if __name__ == "__main__":
    main()
