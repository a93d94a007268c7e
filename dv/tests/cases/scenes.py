#!/usr/bin/env python3
"""Synthetic stereo scenes with ground truth for Clarkston-SDE.

A scene is a stack of textured planar layers seen by two rectified cameras.
Each layer has a disparity plane d(x, y) = d0 + dx * x / W + dy * y / H in
left-image pixels, relative to OFFSET, and covers either the whole frame or a
box given in fractions of the frame. Its texture is smoothed noise, value
noise, cosine stripes, flat, or tiles: faces of one period by tile_height
pixels in a bond
that shifts every other row, each face at 1 + vary * N(0, 1) of the contrast
with dark joints of joint pixels, and every vertical joint moved by up to
jitter pixels. Value noise draws a level in [-1, 1] on a lattice of scale
pixels and blends the lattice with smoothstep weights. A left pixel x sees the point at surface coordinate u = x, and
the right camera sees it at x - d - OFFSET, so a right pixel is rendered by
solving that relation for u on every layer. The nearest layer (largest d) wins
in both views. A scene can add Gaussian camera noise of camera_noise levels
to Y and C of both views. Scenes are deterministic from their seed, and the named scenes
with their seeds and register values are listed in scenes.json next to this
script.

Usage:
    scenes.py --out DIR [--config FILE] [--size WxH ...] [--d-max N] [NAME ...]

With no name every scene is written, and with no --size every size of the
configuration. --d-max replaces the configuration's D_MAX, for builds other
than the test build. Each file is DIR/NAME_WxH.scn.

File format, little-endian:
    4 bytes   magic "CSDS"
    18 int32  version (2), width, height, frames, offset, d_max, prior_en,
              mask_min, mask_max, tex_thresh, alpha_g, alpha_l, eye_x,
              eye_dist, dmax, accuracy_target, margin_g, margin_l
    then per frame, each array row-major over height x width:
      uint32  left camera tdata words (Y in bits 9:0, C in bits 19:10)
      uint32  right camera tdata words
      float32 truth disparity of the left pixel, relative to OFFSET
      uint8   1 where the left pixel is not seen by the right camera
      uint8   1 where the left pixel lies on a textured layer

Cb is on even pixels and Cr on odd ones, as on the camera ports. The reader
is dv/model/csd_scene.cpp.
"""

import argparse
import json
import os
import struct
import sys

import numpy as np

VERSION = 2
Y_MIN, Y_MAX = 64, 940
C_MIN, C_MAX = 64, 960

# surface coordinates reach past the frame on both sides
U_PAD = 512


class Layer:
    def __init__(self, spec, width, height, rng):
        self.width = width
        self.height = height
        self.d0 = float(spec.get("d0", 0))
        self.sx = float(spec.get("dx", 0)) / width
        self.sy = float(spec.get("dy", 0)) / height
        self.box = spec.get("box")
        self.move = float(spec.get("move", 0))
        self.kind = spec.get("texture", "noise")
        self.textured = self.kind != "flat"
        level = float(spec.get("level", 512))
        contrast = float(spec.get("contrast", 0))
        period = float(spec.get("period", 8))

        span = width + 2 * U_PAD
        u = np.arange(span, dtype=np.float64) - U_PAD
        if self.kind == "noise":
            luma = self._smooth(rng.standard_normal((height, span)))
        elif self.kind == "value":
            luma = self._value(rng, height, span, float(spec.get("scale", 2)))
        elif self.kind == "stripes":
            luma = np.tile(np.cos(2 * np.pi * u / period), (height, 1))
        elif self.kind == "tiles":
            luma = self._tiles(spec, u, height, period, rng)
        elif self.kind == "flat":
            luma = np.zeros((height, span))
        else:
            raise ValueError("unknown texture " + self.kind)
        self.y = level + contrast * luma
        chroma = 0.3 * contrast if self.textured else 0.0
        self.cb = 512 + chroma * self._smooth(rng.standard_normal((height, span)))
        self.cr = 512 + chroma * self._smooth(rng.standard_normal((height, span)))

    @staticmethod
    def _tiles(spec, u, height, period, rng):
        # tile faces at +1 plus their own offset, joints at -1
        tile_h = int(spec.get("tile_height", 8))
        joint = int(spec.get("joint", 2))
        bond = float(spec.get("bond", 0.5))
        jitter = int(spec.get("jitter", 0))
        vary = float(spec.get("vary", 0))
        rows = (height + tile_h - 1) // tile_h
        first = int(np.floor(u[0] / period)) - 2
        count = int(np.ceil((u[-1] - u[0]) / period)) + 5
        shift = bond * period * (np.arange(rows) % 2)
        starts = (first + np.arange(count))[None, :] * period + shift[:, None]
        starts = starts + rng.integers(-jitter, jitter + 1, size=(rows, count))
        face = 1.0 + vary * rng.standard_normal((rows, count))
        luma = np.empty((height, u.size))
        for y in range(height):
            r = y // tile_h
            tile = np.searchsorted(starts[r], u, side="right") - 1
            in_joint = (u - starts[r][tile] < joint) | (y - r * tile_h < joint)
            luma[y] = np.where(in_joint, -1.0, face[r][tile])
        # [1 2 1] / 4 along u, as a lens would soften the joints
        out = luma.copy()
        out[:, 1:-1] = 0.25 * luma[:, :-2] + 0.5 * luma[:, 1:-1] + 0.25 * luma[:, 2:]
        return out

    @staticmethod
    def _value(rng, height, span, scale):
        # lattice levels, then smoothstep blending along u and y
        lattice = rng.uniform(-1.0, 1.0, size=(int(height / scale) + 2, int(span / scale) + 2))

        def weights(n):
            pos = np.arange(n) / scale
            cell = np.floor(pos).astype(np.int64)
            t = pos - cell
            return cell, t * t * (3 - 2 * t)

        row, wy = weights(height)
        col, wu = weights(span)
        top = (1 - wu) * lattice[row][:, col] + wu * lattice[row][:, col + 1]
        bottom = (1 - wu) * lattice[row + 1][:, col] + wu * lattice[row + 1][:, col + 1]
        return (1 - wy)[:, None] * top + wy[:, None] * bottom

    @staticmethod
    def _smooth(noise):
        # [1 2 1] / 4 along u keeps sub-pixel shifts smooth, then unit variance
        out = noise.copy()
        out[:, 1:-1] = 0.25 * noise[:, :-2] + 0.5 * noise[:, 1:-1] + 0.25 * noise[:, 2:]
        return out / out.std()

    def disparity(self, u, y):
        return self.d0 + self.sx * u + self.sy * y

    def covers(self, u, y, frame):
        if self.box is None:
            return np.ones(np.broadcast(u, y).shape, dtype=bool)
        x0, y0, x1, y1 = self.box
        shift = self.move * frame
        left = x0 * self.width + shift
        right = x1 * self.width + shift
        return (u >= left) & (u < right) & (y >= y0 * self.height) & (y < y1 * self.height)

    def sample(self, plane, u, y):
        # linear interpolation along u, exact at integer u
        pos = u + U_PAD
        i0 = np.floor(pos).astype(np.int64)
        frac = pos - i0
        rows = np.broadcast_to(y, u.shape).astype(np.int64)
        return (1 - frac) * plane[rows, i0] + frac * plane[rows, i0 + 1]


def render(layers, width, height, offset, frame, noise):
    ys, xs = np.mgrid[0:height, 0:width].astype(np.float64)
    even = (np.arange(width) % 2 == 0)[None, :]

    # left view, u = x
    best_d = np.full((height, width), -np.inf)
    left_layer = np.full((height, width), -1, dtype=np.int64)
    left_y = np.zeros((height, width))
    left_c = np.zeros((height, width))
    for i, layer in enumerate(layers):
        d = layer.disparity(xs, ys)
        cover = layer.covers(xs, ys, frame) & (d >= best_d)
        best_d = np.where(cover, d, best_d)
        left_layer = np.where(cover, i, left_layer)
        left_y = np.where(cover, layer.sample(layer.y, xs, ys), left_y)
        chroma = np.where(even, layer.sample(layer.cb, xs, ys), layer.sample(layer.cr, xs, ys))
        left_c = np.where(cover, chroma, left_c)
    if (left_layer < 0).any():
        raise ValueError("a left pixel sees no layer")

    # right view, x' = u - d(u) - offset solved for u
    best_r = np.full((height, width), -np.inf)
    right_layer = np.full((height, width), -1, dtype=np.int64)
    right_y = np.zeros((height, width))
    right_c = np.zeros((height, width))
    for i, layer in enumerate(layers):
        u = (xs + offset + layer.d0 + layer.sy * ys) / (1.0 - layer.sx)
        if (u < -U_PAD + 1).any() or (u > width + U_PAD - 2).any():
            raise ValueError("layer reaches past its texture")
        d = layer.disparity(u, ys)
        cover = layer.covers(u, ys, frame) & (d >= best_r)
        best_r = np.where(cover, d, best_r)
        right_layer = np.where(cover, i, right_layer)
        right_y = np.where(cover, layer.sample(layer.y, u, ys), right_y)
        chroma = np.where(even, layer.sample(layer.cb, u, ys), layer.sample(layer.cr, u, ys))
        right_c = np.where(cover, chroma, right_c)
    if (right_layer < 0).any():
        raise ValueError("a right pixel sees no layer")

    # a left pixel is occluded when its right position is off the line or
    # shows another layer
    xr = np.rint(xs - best_d - offset).astype(np.int64)
    inside = (xr >= 0) & (xr <= width - 1)
    seen = np.zeros((height, width), dtype=bool)
    rows = ys.astype(np.int64)
    seen[inside] = right_layer[rows[inside], xr[inside]] == left_layer[inside]
    occ = ~seen

    tex = np.array([layer.textured for layer in layers])[left_layer]

    if noise is not None:
        rng, sigma = noise
        left_y, left_c, right_y, right_c = (
            plane + sigma * rng.standard_normal(plane.shape)
            for plane in (left_y, left_c, right_y, right_c))

    def words(yv, cv):
        yq = np.clip(np.rint(yv), Y_MIN, Y_MAX).astype(np.uint32)
        cq = np.clip(np.rint(cv), C_MIN, C_MAX).astype(np.uint32)
        return (cq << 10) | yq

    return (words(left_y, left_c), words(right_y, right_c), best_d.astype(np.float32),
            occ.astype(np.uint8), tex.astype(np.uint8))


def make_scene(name, spec, defaults, d_max, width, height):
    cfg = dict(defaults)
    cfg.update({k: v for k, v in spec.items() if k != "layers"})
    rng = np.random.default_rng(int(cfg["seed"]))
    layers = [Layer(ls, width, height, rng) for ls in spec["layers"]]
    # camera noise from its own generator, so that the layers do not change
    noise = None
    if float(cfg.get("camera_noise", 0)) > 0:
        noise = (np.random.default_rng([int(cfg["seed"]), 1]), float(cfg["camera_noise"]))
    frames = []
    for f in range(int(cfg["frames"])):
        left, right, disp, occ, tex = render(layers, width, height, int(cfg["offset"]), f, noise)
        if disp.min() < 0 or disp.max() > d_max:
            raise ValueError("%s: truth disparity outside [0, %d]" % (name, d_max))
        frames.append((left, right, disp, occ, tex))
    # a scene can list sizes at which it misses the accuracy targets
    if "%dx%d" % (width, height) in cfg.get("accuracy_known", {}):
        cfg["accuracy_target"] = 0
    header = [VERSION, width, height, len(frames), int(cfg["offset"]), d_max]
    header += [int(cfg[k]) for k in ("prior_en", "mask_min", "mask_max", "tex_thresh", "alpha_g",
                                     "alpha_l", "eye_x", "eye_dist", "dmax", "accuracy_target",
                                     "margin_g", "margin_l")]
    return header, frames


def write_scene(path, header, frames):
    with open(path, "wb") as out:
        out.write(b"CSDS")
        out.write(struct.pack("<%di" % len(header), *header))
        for arrays in frames:
            for arr in arrays:
                out.write(np.ascontiguousarray(arr).astype(arr.dtype.newbyteorder("<")).tobytes())


def parse_size(text):
    w, h = text.lower().split("x")
    return int(w), int(h)


def main(argv):
    here = os.path.dirname(os.path.abspath(__file__))
    ap = argparse.ArgumentParser(description="Write synthetic stereo scenes.")
    ap.add_argument("--config", default=os.path.join(here, "scenes.json"))
    ap.add_argument("--out", required=True)
    ap.add_argument("--size", action="append", type=parse_size)
    ap.add_argument("--d-max", type=int)
    ap.add_argument("names", nargs="*")
    args = ap.parse_args(argv)

    with open(args.config) as f:
        config = json.load(f)
    scenes = config["scenes"]
    names = args.names or sorted(scenes)
    sizes = args.size or [tuple(s) for s in config["sizes"]]
    d_max = config["d_max"] if args.d_max is None else args.d_max
    os.makedirs(args.out, exist_ok=True)
    for name in names:
        if name not in scenes:
            ap.error("unknown scene " + name)
        for width, height in sizes:
            header, frames = make_scene(name, scenes[name], config["defaults"], d_max, width,
                                        height)
            path = os.path.join(args.out, "%s_%dx%d.scn" % (name, width, height))
            write_scene(path, header, frames)
            print(path)
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
