#!/usr/bin/env python3
# Integer cross-check of reference model frames
#
# A second, scalar implementation of the specified arithmetic, used only to find slips in
# slr_ref_pkg: it renders a scene and requires the dumped frame to match it bit for bit.

import argparse
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

from slr_float_model import load_memory, parse_scene  # noqa: E402

RGBA8, RGB10A2, YUV420 = 0, 1, 2
FRACTION = 4
WIDE_MAX = 1023 << FRACTION


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def clamp(value, low, high):
    return max(low, min(high, value))




def sat26(value):
    return clamp(value, -(1 << 25), (1 << 25) - 1)


def expand8(c):
    return (c << 2) | (c >> 6)


def rgba8(word):
    return [expand8((word >> (8 * k)) & 255) for k in range(4)]


def widened(color):
    return [k << FRACTION for k in color]


def rgb10a2(word):
    a = (word >> 30) & 3
    return [word & 1023, (word >> 10) & 1023, (word >> 20) & 1023,
            (a << 8) | (a << 6) | (a << 4) | (a << 2) | a]


class Eye:
    def __init__(self, scene, memory):
        self.scene = scene
        self.memory = memory

    def word(self, address):
        return self.memory.get(address >> 2, 0)

    def half(self, address):
        word = self.word(address)
        return (word >> 16) & 0xFFFF if address & 2 else word & 0xFFFF

    # positions

    def position(self, layer, tx, ty, c):
        if not layer["mesh"]:
            return tx << 11, ty << 11
        per_row = self.scene["width"] // 16 + 1
        i, j, ax, ay = tx >> 5, ty >> 5, tx & 31, ty & 31
        result = []
        for coord in range(2):
            total = 0
            for di, dj, weight in ((0, 0, (32 - ax) * (32 - ay)), (1, 0, ax * (32 - ay)),
                                   (0, 1, (32 - ax) * ay), (1, 1, ax * ay)):
                vertex = layer["mesh_base"] + ((j + dj) * per_row + i + di) * 32
                total += weight * signed(self.word(vertex + 4 * (2 * c + coord)), 32)
            result.append(sat26(total >> 14))
        return result

    # homography and divide

    def texel_point(self, layer, px, py):
        h = layer["h"]
        x = ((h[0] * px + h[1] * py) >> 2) + (h[2] << 18)
        y = ((h[3] * px + h[4] * py) >> 2) + (h[5] << 18)
        w = ((h[6] * px + h[7] * py) >> 2) + (h[8] << 26)
        if w <= (self.scene["w_thresh"] << 26) or w < (1 << 16):
            return None
        n = w.bit_length() - 1
        m = w >> (n - 23) if n >= 23 else w << (23 - n)
        r = ((1 << 47) - 1) // m
        half = (1 << (n - 17)) if n > 16 else 0
        return (sat26((4 * (x >> 16) * r + half) >> (n - 16)),
                sat26((4 * (y >> 16) * r + half) >> (n - 16)))

    # bilinear

    @staticmethod
    def filtered(u, v, fetch):
        su, sv = u - 512, v - 512
        i0, j0, fx, fy = su >> 10, sv >> 10, su & 1023, sv & 1023
        taps = ((i0, j0, (1024 - fx) * (1024 - fy)), (i0 + 1, j0, fx * (1024 - fy)),
                (i0, j0 + 1, (1024 - fx) * fy), (i0 + 1, j0 + 1, fx * fy))
        values = [fetch(i, j) for i, j, _ in taps]
        return [(sum(t[2] * val[k] for t, val in zip(taps, values)) + (1 << 15)) >> 16
                for k in range(len(values[0]))]

    def sample(self, layer, tx, ty, c):
        """Filtered colour and alpha of channel c, with four fraction bits."""
        ctx = self.scene["ctx"].get(layer["owner"], {"halted": 0})
        if ctx["halted"]:
            fill = widened(rgba8(ctx["fill"]))
            return fill[c], fill[3]
        border = widened(rgba8(layer["border"]))
        width, height = layer["width"], layer["height"]
        point = self.texel_point(layer, *self.position(layer, tx, ty, c))

        if layer["fmt"] == YUV420:
            if point is None or not (0 <= point[0] <= 1024 * width and 0 <= point[1] <= 1024 * height):
                return border[c], border[3]
            u, v = point
            pitch = layer["pitch"]

            def luma(i, j):
                i, j = clamp(i, 0, width - 1), clamp(j, 0, height - 1)
                return [self.half(layer["base"] + j * pitch + 2 * i) >> 6]

            def chroma(i, j):
                i = clamp(i, 0, (width + 1) // 2 - 1)
                j = clamp(j, 0, (height + 1) // 2 - 1)
                word = self.word(layer["chroma_base"] + j * pitch + 4 * i)
                return [(word >> 6) & 1023, (word >> 22) & 1023]

            yuv = self.scene["yuv"]
            site_x, site_y = yuv[11], yuv[12]
            (y_val,) = self.filtered(u, v, luma)
            cb, cr = self.filtered((u + 512 * site_x) >> 1, (v + 512 * site_y) >> 1, chroma)
            m = [signed(k, 16) for k in yuv[0:9]]
            total = (m[3 * c] * (y_val - 16 * yuv[9]) + m[3 * c + 1] * (cb - 16 * yuv[10])
                     + m[3 * c + 2] * (cr - 16 * yuv[10]) + (1 << 13))
            return clamp(total >> 14, 0, 1023) << FRACTION, WIDE_MAX

        if point is None:
            return border[c], border[3]

        border_texel = rgba8(layer["border"])

        def texel(i, j):
            if not (0 <= i < width and 0 <= j < height):
                return border_texel
            word = self.word(layer["base"] + j * layer["pitch"] + 4 * i)
            return rgb10a2(word) if layer["fmt"] == RGB10A2 else rgba8(word)

        color = self.filtered(point[0], point[1], texel)
        return color[c], color[3]

    # composition and sharpen

    def composite(self, x, y):
        d = [((self.scene["bg"] >> (10 * c)) & 1023) << FRACTION for c in range(3)]
        for index in sorted(self.scene["layers"]):
            layer = self.scene["layers"][index]
            x0, y0, x1, y1 = layer["rect"]
            if not (layer["owner_valid"] and layer["enable"] and x0 <= x < x1 and y0 <= y < y1):
                continue
            for c in range(3):
                s, a = self.sample(layer, 2 * x + 1, 2 * y + 1, c)
                t = (WIDE_MAX - a) * d[c]
                q = (t + 8) >> 4
                d[c] = min(WIDE_MAX, s + ((q + 512 + ((q + 512) >> 10)) >> 10))
        return d

    def frame(self):
        width, height = self.scene["width"], self.scene["height"]
        pixels = [[self.composite(x, y) for x in range(width)] for y in range(height)]
        enable, *kernel, shift = self.scene["sharpen"]
        if not enable:
            return [[[min(1023, (value + 8) >> 4) for value in pixel] for pixel in row]
                    for row in pixels]

        # sharpen the composite with its four fraction bits
        kernel = [signed(k, 8) for k in kernel]
        shift = (shift & 15) + FRACTION
        rnd = 1 << (shift - 1)
        out = []
        for y in range(height):
            row = []
            for x in range(width):
                pixel = []
                for c in range(3):
                    total = sum(kernel[3 * i + j]
                                * pixels[clamp(y + i - 1, 0, height - 1)][clamp(x + j - 1, 0, width - 1)][c]
                                for i in range(3) for j in range(3))
                    pixel.append(clamp((total + rnd) >> shift, 0, 1023))
                row.append(pixel)
            out.append(row)
        return out


def main():
    parser = argparse.ArgumentParser(description="Check a reference model frame bit for bit.")
    parser.add_argument("scene")
    parser.add_argument("frame")
    args = parser.parse_args()

    name = os.path.splitext(os.path.basename(args.scene))[0]
    scene = parse_scene(args.scene)
    memory = load_memory(os.path.splitext(args.scene)[0] + ".mem")
    expected = Eye(scene, memory).frame()

    with open(args.frame) as handle:
        words = [int(line, 16) for line in handle if line.strip()]
    width, height = scene["width"], scene["height"]
    if len(words) != width * height:
        print(f"{name}: {len(words)} pixels, expected {width * height}")
        return 1

    mismatches = 0
    for p, word in enumerate(words):
        y, x = divmod(p, width)
        want = expected[y][x]
        got = [(word >> (10 * c)) & 1023 for c in range(3)]
        if got != want:
            mismatches += 1
            if mismatches <= 10:
                print(f"  ({x}, {y}): frame {got}, integer check {want}")
    print(f"{name}: {width * height} pixels, {mismatches} mismatches")
    return 0 if mismatches == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
