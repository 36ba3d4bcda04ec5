#!/usr/bin/env python3
# Accuracy case generator
#
# Writes seeded scenes into dv/tests/cases/: the case lists warp.list and mix.list, and per case
# a .scene file (one "key values" line per item) and a .mem memory image ("@address" lines
# followed by one 32-bit word per line, all hex). Run it again after a change and commit its
# output with it.

import argparse
import math
import os

import numpy as np
from scipy.ndimage import gaussian_filter

FRAME = 48
RGBA8, RGB10A2, YUV420 = 0, 1, 2


def smooth_field(rng, height, width, sigma, low, high):
    """Band-limited noise scaled to [low, high], standing in for rendered eye-buffer content."""
    noise = rng.standard_normal((height, width))
    field = gaussian_filter(noise, sigma, mode="wrap")
    field = (field - field.min()) / (field.max() - field.min())
    return low + field * (high - low)


def color_image(rng, height, width, sigma=3.0):
    # each channel gets its own field plus a gentle ramp
    yy, xx = np.mgrid[0:height, 0:width]
    channels = []
    for c in range(3):
        ramp = (xx * math.cos(c) + yy * math.sin(c + 1)) / (width + height)
        field = smooth_field(rng, height, width, sigma, 0.1, 0.9)
        channels.append(np.clip(0.75 * field + 0.25 * (ramp - ramp.min()), 0.0, 1.0))
    return np.stack(channels, axis=-1)


def to_reg(value, frac):
    word = int(round(value * (1 << frac)))
    if not -(1 << 31) <= word < (1 << 31):
        raise ValueError(f"homography term {value} does not fit with {frac} fraction bits")
    return word & 0xFFFFFFFF


def homography_regs(matrix):
    """Register words h0..h8 for a panel-to-texel matrix, normalised to h8 = 1 unless the
    perspective terms then overflow their 40 fraction bits."""
    m = np.asarray(matrix, dtype=float)
    m = m / m[2, 2]
    largest = max(abs(m[2, 0]), abs(m[2, 1]))
    if largest > 0.0015:
        m = m * (0.0015 / largest)
    fracs = [24, 24, 16, 24, 24, 16, 40, 40, 24]
    return [to_reg(m.flat[k], fracs[k]) for k in range(9)]


def affine(angle_deg, magnify, frame_centre, tex_centre):
    """Texel coordinates of panel points under a rotation and magnification about the centres."""
    a = math.radians(angle_deg)
    inverse = np.array([[math.cos(a), math.sin(a)], [-math.sin(a), math.cos(a)]]) / magnify
    offset = np.array(tex_centre) - inverse @ np.array(frame_centre)
    return np.array([[inverse[0, 0], inverse[0, 1], offset[0]],
                     [inverse[1, 0], inverse[1, 1], offset[1]],
                     [0.0, 0.0, 1.0]])


def quad_homography(source, target):
    """3x3 matrix mapping four source points onto four target points."""
    rows = []
    rhs = []
    for (x, y), (u, v) in zip(source, target):
        rows.append([x, y, 1, 0, 0, 0, -u * x, -u * y])
        rows.append([0, 0, 0, x, y, 1, -v * x, -v * y])
        rhs.extend([u, v])
    h = np.linalg.solve(np.array(rows, dtype=float), np.array(rhs, dtype=float))
    return np.append(h, 1.0).reshape(3, 3)


class Memory:
    def __init__(self):
        self.runs = []

    def write_rows(self, base, pitch, words):
        for j, row in enumerate(words):
            self.runs.append((base + j * pitch, [int(w) & 0xFFFFFFFF for w in row]))

    def save(self, path):
        with open(path, "w") as out:
            for address, words in self.runs:
                out.write(f"@{address:x}\n")
                for w in words:
                    out.write(f"{w:08x}\n")


def pitch_of(width, bytes_per_texel):
    return (width * bytes_per_texel + 63) // 64 * 64


def rgba8_words(rgb, alpha):
    a8 = np.round(alpha * 255).astype(np.int64)
    c8 = np.round(rgb * a8[..., None]).astype(np.int64)
    c8 = np.minimum(c8, a8[..., None])
    return c8[..., 0] | (c8[..., 1] << 8) | (c8[..., 2] << 16) | (a8 << 24)


def rgb10a2_words(rgb):
    c10 = np.round(rgb * 1023).astype(np.int64)
    return c10[..., 0] | (c10[..., 1] << 10) | (c10[..., 2] << 20) | (3 << 30)


def yuv_planes(rgb, height, width):
    """10-bit limited-range BT.709 luma and 2x2-averaged chroma of an RGB image."""
    r, g, b = rgb[..., 0], rgb[..., 1], rgb[..., 2]
    luma = 0.2126 * r + 0.7152 * g + 0.0722 * b
    cb = (b - luma) / 1.8556
    cr = (r - luma) / 1.5748
    y10 = np.round(64 + 876 * luma).astype(np.int64)
    ch = (height + 1) // 2
    cw = (width + 1) // 2
    pad_cb = np.pad(cb, ((0, 2 * ch - height), (0, 2 * cw - width)), mode="edge")
    pad_cr = np.pad(cr, ((0, 2 * ch - height), (0, 2 * cw - width)), mode="edge")
    cb2 = pad_cb.reshape(ch, 2, cw, 2).mean(axis=(1, 3))
    cr2 = pad_cr.reshape(ch, 2, cw, 2).mean(axis=(1, 3))
    cb10 = np.round(512 + 896 * cb2).astype(np.int64)
    cr10 = np.round(512 + 896 * cr2).astype(np.int64)
    return y10, cb10, cr10



def yuv_709_matrix():
    """BT.709 limited-range 10-bit YUV to full-range RGB, signed with 10 fraction bits."""
    luma = 1023 / 876
    chroma = 1023 / 896
    rows = [[luma, 0.0, 1.5748 * chroma],
            [luma, -0.1873 * chroma, -0.4681 * chroma],
            [luma, 1.8556 * chroma, 0.0]]
    return [int(round(1024 * v)) for row in rows for v in row]


class Scene:
    def __init__(self, name):
        self.name = name
        self.mem = Memory()
        self.lines = [f"frame {FRAME} {FRAME}", "bg 0x00000000", "w_thresh 0x00000100",
                      "sharpen 0 0 0 0 0 1 0 0 0 0 0",
                      "yuv 0 0 0 0 0 0 0 0 0 0 0 0 0"]
        self.layers = []

    def set(self, key, text):
        self.lines = [ln for ln in self.lines if not ln.startswith(key + " ")]
        self.lines.append(f"{key} {text}")

    def add_layer(self, index, fmt, base, width, height, h_regs, rect, owner=1, mesh_base=None,
                  chroma_base=0, border=0, protect=0):
        pitch = pitch_of(width, 2 if fmt == YUV420 else 4)
        mesh = 1 if mesh_base is not None else 0
        self.layers.append(
            f"layer {index} 1 {owner} 1 {fmt} {mesh} {protect} 0x{base:x} 0x{chroma_base:x} "
            f"0x{mesh_base or 0:x} {pitch} {width} {height} 0x{border:08x} "
            f"{rect[0]} {rect[1]} {rect[2]} {rect[3]}")
        self.layers.append(f"h {index} " + " ".join(f"0x{w:08x}" for w in h_regs))
        return pitch

    def save(self, folder):
        with open(os.path.join(folder, self.name + ".scene"), "w") as out:
            out.write(f"# {self.name}\n")
            for ln in self.lines + self.layers:
                out.write(ln + "\n")
        self.mem.save(os.path.join(folder, self.name + ".mem"))


def add_rgba8_texture(scene, rng, base, width, height, alpha=None, sigma=3.0):
    rgb = color_image(rng, height, width, sigma)
    if alpha is None:
        alpha = np.ones((height, width))
    scene.mem.write_rows(base, pitch_of(width, 4), rgba8_words(rgb, alpha))


def add_rgb10a2_texture(scene, rng, base, width, height, sigma=3.0):
    rgb = color_image(rng, height, width, sigma)
    scene.mem.write_rows(base, pitch_of(width, 4), rgb10a2_words(rgb))


def mesh_words(per_channel_points):
    """Mesh rows of 8 words per vertex from [channel][j][i] = (x, y) panel positions."""
    rows = []
    vertices = per_channel_points[0].shape[0]
    for j in range(vertices):
        row = []
        for i in range(per_channel_points[0].shape[1]):
            for c in range(3):
                x, y = per_channel_points[c][j, i]
                row.append(int(round(x * 65536)) & 0xFFFFFFFF)
                row.append(int(round(y * 65536)) & 0xFFFFFFFF)
            row.extend([0, 0])
        rows.append(row)
    return rows


def case_rot10(rng):
    scene = Scene("rot10_rgba8")
    base = 0x80_0000_0000
    add_rgba8_texture(scene, rng, base, 64, 64)
    h = homography_regs(affine(10.0, 1.0, (24, 24), (32, 32)))
    scene.add_layer(0, RGBA8, base, 64, 64, h, (0, 0, FRAME, FRAME), border=0xff204060)
    return scene


def case_mag13(rng):
    scene = Scene("mag13_rgb10a2")
    base = 0x10_0000
    add_rgb10a2_texture(scene, rng, base, 40, 40)
    h = homography_regs(affine(0.0, 1.3, (24, 24), (20, 20)))
    scene.add_layer(0, RGB10A2, base, 40, 40, h, (0, 0, FRAME, FRAME))
    return scene


def case_tilt(rng):
    scene = Scene("tilt_rgba8")
    base = 0x20_0000
    add_rgba8_texture(scene, rng, base, 56, 56)
    corners = [(0, 0), (FRAME, 0), (FRAME, FRAME), (0, FRAME)]
    target = [(10, 6), (46, 6), (52, 50), (4, 50)]
    h = homography_regs(quad_homography(corners, target))
    scene.add_layer(0, RGBA8, base, 56, 56, h, (0, 0, FRAME, FRAME), border=0xff000000)
    return scene


def case_ca_mesh(rng):
    scene = Scene("ca_mesh_rgba8")
    base = 0x30_0000
    mesh_base = 0x38_0000
    add_rgba8_texture(scene, rng, base, 56, 56)

    # barrel distortion with a per-channel scale for lateral colour
    vertices = FRAME // 16 + 1
    jj, ii = np.mgrid[0:vertices, 0:vertices]
    points = np.stack([ii * 16.0, jj * 16.0], axis=-1)
    centre = np.array([FRAME / 2, FRAME / 2])
    offset = points - centre
    radius2 = (offset ** 2).sum(axis=-1, keepdims=True) / (FRAME / 2) ** 2
    per_channel = []
    for scale in (1.015, 1.0, 0.985):
        per_channel.append(centre + offset * (1 + 0.06 * radius2) * scale)
    scene.mem.write_rows(mesh_base, vertices * 32, mesh_words(per_channel))

    h = homography_regs(affine(3.0, 1.0, (24, 24), (28, 28)))
    scene.add_layer(0, RGBA8, base, 56, 56, h, (0, 0, FRAME, FRAME), mesh_base=mesh_base)
    return scene


def case_two_layers(rng):
    scene = Scene("two_layers")
    base0 = 0x40_0000
    base1 = 0x48_0000
    scene.set("bg", "0x0c832064")
    add_rgb10a2_texture(scene, rng, base0, 56, 56)
    alpha = smooth_field(rng, 32, 32, 4.0, 0.25, 0.85)
    add_rgba8_texture(scene, rng, base1, 32, 32, alpha=alpha)
    h0 = homography_regs(affine(5.0, 1.0, (24, 24), (28, 28)))
    h1 = homography_regs(affine(-8.0, 1.1, (24, 24), (16, 16)))
    scene.add_layer(0, RGB10A2, base0, 56, 56, h0, (0, 0, FRAME, FRAME))
    scene.add_layer(1, RGBA8, base1, 32, 32, h1, (8, 12, 40, 36), owner=2, border=0x40102030)
    return scene


def case_yuv(rng):
    scene = Scene("yuv420_odd")
    base = 0x50_0000
    chroma_base = 0x58_0000
    width, height = 57, 50
    rgb = color_image(rng, height, width, 3.5)
    y10, cb10, cr10 = yuv_planes(rgb, height, width)

    # luma as 16-bit samples, two to a word
    luma = np.pad(y10 << 6, ((0, 0), (0, width % 2)))
    luma_words = luma[:, 0::2] | (luma[:, 1::2] << 16)
    pitch = pitch_of(width, 2)
    scene.mem.write_rows(base, pitch, luma_words)
    scene.mem.write_rows(chroma_base, pitch, (cb10 << 6) | (cr10 << 22))

    scene.set("yuv", " ".join(str(m) for m in yuv_709_matrix()) + " 64 512 0 1")
    h = homography_regs(affine(4.0, 1.2, (24, 24), (28.5, 25)))
    scene.add_layer(0, YUV420, base, width, height, h, (0, 0, FRAME, FRAME),
                    chroma_base=chroma_base, border=0xff000000)
    return scene


def case_sharpen(rng):
    scene = case_rot10(rng)
    scene.name = "rot10_sharpen"
    scene.set("sharpen", "1 0 -1 0 -1 20 -1 0 -1 0 4")
    return scene


# Single-layer warps, and scenes that add partial-alpha layers, YUV or sharpen
CASE_LISTS = {
    "warp.list": [case_rot10, case_mag13, case_tilt, case_ca_mesh],
    "mix.list": [case_two_layers, case_yuv, case_sharpen],
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    here = os.path.dirname(os.path.abspath(__file__))
    parser.add_argument("--out", default=os.path.join(here, "..", "tests", "cases"))
    parser.add_argument("--seed", type=int, default=2160)
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    index = 0
    for list_name, makers in CASE_LISTS.items():
        names = []
        for make in makers:
            rng = np.random.default_rng(args.seed + index)
            index += 1
            scene = make(rng)
            scene.save(args.out)
            names.append(scene.name)
            print(f"wrote {scene.name}")
        with open(os.path.join(args.out, list_name), "w") as out:
            out.write("\n".join(names) + "\n")


if __name__ == "__main__":
    main()
