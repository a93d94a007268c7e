#!/usr/bin/env python3
"""Stimulus and expected fused rows and prior samples for the csd_dense unit test,
written from design.rst (dense fields, fusion, prior)."""

import argparse
import random

D_MAX = 63
W_MAX = 256
H_SHORT = 32
FILL_EDGE = 4
FILL_SPAN = 16
EDGE_AGREE = 1
MEDIAN_AGREE = 1
CONSENSUS_TAPS = 3
CONSENSUS_SPREAD = 2


def recip(m):
    return ((1 << 20) + 2 * m) // (4 * m)


def clamp(v, lo, hi):
    return max(lo, min(hi, v))


def fill(samples, width):
    """Horizontal fill of one sparse field; samples is a list of (kept, d) per column.
    Returns values, flags and the long-gap marks."""
    kept = [(4 * c + 2, d) for c, (k, d) in enumerate(samples) if k]
    if not kept:
        return None
    value = [0] * width
    flag = [0] * width
    gap = [0] * width
    first_p, first_v = kept[0]
    last_p, last_v = kept[-1]
    for x in range(width):
        if x < first_p:
            value[x], flag[x] = first_v, 0
        elif x > last_p:
            value[x], flag[x] = last_v, 0
        elif x == last_p:
            value[x], flag[x] = last_v, 1
    for (pa, va), (pb, vb) in zip(kept, kept[1:]):
        m = (pb - pa) // 4
        edge = abs(vb - va) > FILL_EDGE or m > FILL_SPAN
        level_gap = abs(vb - va) <= FILL_EDGE and m > FILL_SPAN
        for x in range(pa, pb):
            f = va + (((vb - va) * recip(m) * (x - pa) + (1 << 19)) >> 20)
            value[x] = clamp(f, 0, D_MAX)
            flag[x] = 0 if edge and x != pa else 1
            gap[x] = 1 if level_gap and x != pa else 0
    return value, flag, gap


def median_field(filled, j, rows, width, long_gaps):
    """Vertical seven-tap median at fine row j; filled[r] is None for an empty row.
    long_gaps opens the long gaps of row j that the row above does not contradict.
    A pixel that row j does not flag itself falls back on the valid taps."""
    taps = [clamp(j - 3 + t, 0, rows - 1) for t in range(7)]
    order = [clamp(j + o, 0, rows - 1) for o in (0, 1, -1, 2, -2, 3, -3)]
    fallback = next((r for r in order if filled[r] is not None), None)
    if fallback is None:
        return [0] * width, [0] * width
    rows_used = [r if filled[r] is not None else fallback for r in taps]
    own = filled[j]
    pick = filled[rows_used[3]]
    above_filled = j > 0 and filled[j - 1] is not None
    below_filled = j + 1 < rows and filled[j + 1] is not None
    above_open = j == 0 or above_filled
    below_open = j + 1 == rows or below_filled
    near = own is not None or (above_filled and below_filled)
    # a row beside an empty row is checked against the filled row on its other side
    check = None
    if own is not None and j > 0 and filled[j - 1] is None and below_filled:
        check = filled[j + 1]
    if own is not None and j + 1 < rows and filled[j + 1] is None and above_filled:
        check = filled[j - 1]
    above = filled[j - 1] if j > 0 else None
    value = []
    flag = []
    for x in range(width):
        vals = sorted(filled[r][0][x] for r in rows_used)
        med = vals[3]
        value.append(med)
        f = near and pick[1][x] == 1
        if long_gaps and j > 0 and own is not None and own[2][x]:
            same = above is not None and above[1][x] == 1 and abs(above[0][x] - own[0][x]) <= FILL_EDGE
            f = not same
        f = f and abs(pick[0][x] - med) <= MEDIAN_AGREE
        if check is not None and abs(check[0][x] - own[0][x]) > EDGE_AGREE:
            f = False
        own_flag = own is not None and own[1][x] == 1
        if not f and not own_flag:
            # filled rows only, and from one side only with a filled row on the other
            valid = []
            from_above = from_below = False
            for t, r in enumerate(taps):
                if filled[r] is not None and filled[r][1][x]:
                    valid.append(filled[r][0][x])
                    from_above = from_above or t < 3
                    from_below = from_below or t > 3
            valid.sort()
            sides = (from_above and from_below) or (from_above and below_open) or (from_below and above_open)
            if sides and len(valid) >= CONSENSUS_TAPS and valid[-1] - valid[0] <= CONSENSUS_SPREAD:
                value[-1] = valid[(len(valid) - 1) // 2]
                f = True
        flag.append(1 if f else 0)
    return value, flag


def fuse(ml, fl, mr, fr, width, offset):
    hit = [None] * width
    for xp in range(width):
        xl = clamp(xp + mr[xp] + offset, 0, width - 1)
        if hit[xl] is None:
            hit[xl] = (xp, fr[xp])
    out = []
    held = None
    held_at = None
    prev = None
    for x in range(width):
        rl = clamp(x - ml[x] - offset, 0, width - 1)
        if hit[x] is not None:
            cand, flag = rl, fl[x]
            held = hit[x]
            held_at = x
        elif held is not None:
            cand, flag = held[0], held[1] if x == held_at + 1 else 0
        else:
            cand, flag = rl, fl[x]
        r = cand if x == 0 else max(prev, cand)
        prev = r
        out.append((r, flag))
    return out


def sparse_row(rng, cols, style, base):
    row = []
    if style == "empty":
        return [(0, 0)] * cols
    if style == "single":
        c = rng.randrange(cols)
        return [(1, rng.randrange(D_MAX + 1)) if i == c else (0, 0) for i in range(cols)]
    if style == "gappy":
        # Level samples more than 16 columns apart, at the frame's level or off it
        row = [(0, rng.randrange(D_MAX + 1)) for _ in range(cols)]
        level = clamp(base + rng.choice((0, 0, 20, -20)), 2, D_MAX - 2)
        c = rng.randrange(3)
        while c < cols:
            row[c] = (1, level + rng.randrange(-2, 3))
            c += rng.randrange(17, 30)
        return row
    keep = {"dense": 0.9, "sparse": 0.25, "edge": 0.6}[style]
    for c in range(cols):
        if rng.random() < keep:
            if style == "edge":
                d = rng.choice((0, D_MAX, rng.randrange(D_MAX + 1)))
            else:
                d = clamp(base + rng.randrange(-6, 7), 0, D_MAX)
            row.append((1, d))
        else:
            row.append((0, rng.randrange(D_MAX + 1)))
    return row


class Slots:
    """Parameter set slots as csd_in hands them out: the first slot after the previous
    frame's that neither the previous frame nor the last two frames with a complete
    block-row hold."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.last = 0
        self.work = []

    def start(self):
        for step in (1, 2, 3):
            slot = (self.last + step) % 4
            if slot not in self.work:
                break
        self.last = slot
        return slot

    def end(self, lines):
        if lines >= 16:
            self.work = [self.last] + self.work[:1]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    # (width, height, offset, eof lines or None, empty-row probability, rows sent before
    # a reset in mid-frame or None, lines of the short frames that follow at once);
    # None alone is a reset once every frame is out, and "drop" a frame whose slot the
    # next frame takes after five of its rows, as if csd_lmatch had given it up. Short
    # frames have no complete
    # block-row, so they only start and end, in their own slots, while the rows of the
    # frame before are still being sent, and so does the next frame's start.
    frames = [
        (W_MAX, 128, 0, None, 0.1, None, []),
        (64, 64, -20, 37, 0.5, None, []),
        None,
        (96, 32, 17, None, 0.9, None, []),
        (128, 64, 5, None, 0.1, 9, []),
        (32, 16, 3, None, 0.2, None, []),
        (128, 48, -100, None, 0.3, None, []),
        (64, 48, 9, 30, 0.2, None, [4]),
        (96, 32, -7, 17, 0.3, None, [1, 1, 15]),
        (128, 32, 11, 31, 0.1, None, [1]),
        (32, 32, 0, 16, 0.2, None, [3, 1]),
        "drop",
        (64, 32, -3, None, 0.2, None, []),
    ]
    styles = ["dense", "dense", "sparse", "edge", "single", "gappy"]

    script = []
    fused = []
    prior = []
    parity = 1
    done = 0
    slots = Slots()
    started = None
    for index, entry in enumerate(frames):
        if entry == "drop":
            # Its outputs are skipped; the next frame reuses its slot
            parity ^= 1
            slot = slots.start()
            width, height, offset = 96, 64, 4
            cols = width // 4
            script.append(f"D {done}")
            script.append(f"P {slot} {width} {height} {offset}")
            script.append(f"F {parity} {slot} 0")
            for j in range(5):
                script.append(f"S {parity} {slot} {j} {cols} 0")
                for c in range(cols):
                    script.append(f"1 {rng.randrange(D_MAX + 1):x} {rng.randrange(2)} {rng.randrange(D_MAX + 1):x}")
            script.append(f"K {parity + 2 * slot}")
            script.append(f"W {rng.randrange(1, 600)}")
            slots.last = (slot + 3) % 4
            slots.work = []
            continue
        if entry is None:
            # Idle reset, the next frame has parity 0
            script.append(f"D {done}")
            script.append(f"Z {rng.randrange(1, 20)}")
            parity = 1
            slots.reset()
            continue
        width, height, offset, eof_lines, p_empty, reset_after, shorts = entry
        lines = eof_lines if eof_lines is not None else height
        rows = 4 * (lines // 16) if eof_lines is not None else height // 4
        cols = width // 4
        if started is None:
            parity ^= 1
            slot = slots.start()
            script.append(f"P {slot} {width} {height} {offset}")
            script.append(f"F {parity} {slot} {rows if reset_after is None else 0}")
        else:
            parity, slot = started
            started = None
        tag = parity + 2 * slot
        if reset_after is not None:
            # Outputs of this frame are dropped; the next frame after the reset has parity 0
            script.append(f"D {done}")
            script.append("I")
            for j in range(reset_after):
                script.append(f"S {parity} {slot} {j} {cols} 0")
                for c in range(cols):
                    script.append(f"1 {rng.randrange(D_MAX + 1):x} {rng.randrange(2)} {rng.randrange(D_MAX + 1):x}")
            script.append(f"Z {rng.randrange(10, 400)}")
            parity = 1
            slots.reset()
            continue
        if done >= 2:
            script.append(f"D {done - 1}")
        done += 1
        # Frame end and what follows it, sent before the last rows when the frame is cut
        tail = []
        tail.append(f"E {parity} {slot} {lines}")
        slots.end(lines)
        if eof_lines is not None:
            next_parity = parity
            for short in shorts:
                next_parity ^= 1
                short_slot = slots.start()
                tail.append(f"P {short_slot} {rng.choice((32, 64, W_MAX))} {H_SHORT} {rng.randrange(-9, 9)}")
                tail.append(f"F {next_parity} {short_slot} 0")
                tail.append(f"E {next_parity} {short_slot} {short}")
                slots.end(short)
            following = frames[index + 1] if index + 1 < len(frames) else None
            if isinstance(following, tuple) and following[5] is None:
                next_parity ^= 1
                next_slot = slots.start()
                f_lines = following[3] if following[3] is not None else following[1]
                f_rows = 4 * (f_lines // 16) if following[3] is not None else following[1] // 4
                tail.append(f"P {next_slot} {following[0]} {following[1]} {following[2]}")
                tail.append(f"F {next_parity} {next_slot} {f_rows}")
                started = (next_parity, next_slot)
            split = max(rows - 3, 1)
        else:
            split = rows
        if eof_lines is None and rng.random() < 0.5:
            script.append(tail.pop(0))
        sparse = {0: [], 1: []}
        base = rng.randrange(D_MAX + 1)
        for j in range(rows):
            if j == split:
                script.extend(tail)
                tail = []
            script.append(f"S {parity} {slot} {j} {cols} {rng.randrange(3)}")
            fields = []
            for field in range(2):
                style = "empty" if rng.random() < p_empty else rng.choice(styles)
                fields.append(sparse_row(rng, cols, style, base))
            for c in range(cols):
                (lk, ld), (rk, rd) = fields[0][c], fields[1][c]
                script.append(f"{lk} {ld:x} {rk} {rd:x}")
            sparse[0].append(fields[0])
            sparse[1].append(fields[1])
        script.extend(tail)
        filled = [[fill(r, width) for r in sparse[field]] for field in range(2)]
        for j in range(rows):
            ml, fl = median_field(filled[0], j, rows, width, True)
            mr, fr = median_field(filled[1], j, rows, width, False)
            for x, (r, flag) in enumerate(fuse(ml, fl, mr, fr, width, offset)):
                fused.append(f"{tag} {j:x} {x:x} {int(x == width - 1)} {r:x} {flag}")
            for b in range(cols):
                x = 4 * b + 2
                prior.append(f"{tag} {j:x} {b:x} {int(b == cols - 1)} {fl[x]} {ml[x]:x} {fr[x]} {mr[x]:x}")
    script.append(f"D {done}")
    script.append("X")

    with open(f"{args.out}/dense_script.txt", "w") as fh:
        fh.write("\n".join(script) + "\n")
    with open(f"{args.out}/dense_fused.txt", "w") as fh:
        fh.write("\n".join(fused) + "\n")
    with open(f"{args.out}/dense_prior.txt", "w") as fh:
        fh.write("\n".join(prior) + "\n")


if __name__ == "__main__":
    main()
