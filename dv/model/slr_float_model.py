#!/usr/bin/env python3
# Floating-point accuracy model
# Frame dump format: one hex pixel word per line (R 9:0, G 19:10, B 29:20), raster order.

import argparse
import os
import sys

import numpy as np
from scipy.ndimage import correlate, map_coordinates, minimum_filter

RGBA8, RGB10A2, YUV420 = 0, 1, 2
TARGET_SHARE = 0.995
TARGET_MAX = 4.0
CHANNELS = "RGB"

# Keep in-bounds samples this far above the W threshold, where the colour steps.
W_MARGIN = 1e-4


def signed32(word):
    return word - (1 << 32) if word & 0x80000000 else word


def parse_scene(path):
    scene = {"layers": {}, "ctx": {}, "sharpen": [0, 0, 0, 0, 0, 1, 0, 0, 0, 0, 0],
             "yuv": [0] * 13, "bg": 0, "w_thresh": 0x100}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            key, values = fields[0], fields[1:]
            try:
                if key == "frame":
                    scene["width"], scene["height"] = int(values[0]), int(values[1])
                elif key == "bg":
                    scene["bg"] = int(values[0], 16)
                elif key == "w_thresh":
                    scene["w_thresh"] = signed32(int(values[0], 16))
                elif key == "sharpen":
                    scene["sharpen"] = [int(v) for v in values]
                elif key == "yuv":
                    scene["yuv"] = [int(v) for v in values]
                elif key == "ctx":
                    scene["ctx"][int(values[0])] = {"halted": int(values[1]),
                                                    "fill": int(values[2], 16),
                                                    "secure": int(values[3])}
                elif key == "layer":
                    v = values
                    layer = scene["layers"].setdefault(int(v[0]), {})
                    layer.update({
                        "owner_valid": int(v[1]), "owner": int(v[2]), "enable": int(v[3]),
                        "fmt": int(v[4]), "mesh": int(v[5]), "protect": int(v[6]),
                        "base": int(v[7], 16), "chroma_base": int(v[8], 16),
                        "mesh_base": int(v[9], 16), "pitch": int(v[10]), "width": int(v[11]),
                        "height": int(v[12]), "border": int(v[13], 16),
                        "rect": [int(x) for x in v[14:18]]})
                    if len(v) != 18:
                        raise ValueError("field count")
                elif key == "h":
                    if len(values) != 10:
                        raise ValueError("field count")
                    layer = scene["layers"].setdefault(int(values[0]), {})
                    layer["h"] = [signed32(int(x, 16)) for x in values[1:]]
                else:
                    raise ValueError("unknown key")
            except (ValueError, IndexError) as error:
                raise SystemExit(f"{path}:{number}: unparsed scene line ({error}): {line.strip()}")
    if len(scene["sharpen"]) != 11 or len(scene["yuv"]) != 13 or "width" not in scene:
        raise SystemExit(f"{path}: incomplete scene")
    return scene


def load_memory(path):
    memory = {}
    address = 0
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            token = line.strip()
            if not token or token.startswith("#"):
                continue
            try:
                if token.startswith("@"):
                    address = int(token[1:], 16)
                else:
                    memory[address >> 2] = int(token, 16)
                    address += 4
            except ValueError:
                raise SystemExit(f"{path}:{number}: unparsed memory line: {token}")
    return memory


def read_plane(memory, base, pitch, width, height, bytes_per_sample):
    """Samples of a plane as integers, 16-bit samples taken from their half of each word."""
    plane = np.zeros((height, width), dtype=np.int64)
    for j in range(height):
        for i in range(width):
            address = base + j * pitch + i * bytes_per_sample
            word = memory.get(address >> 2, 0)
            if bytes_per_sample == 2:
                word = (word >> 16) if address & 2 else (word & 0xFFFF)
            plane[j, i] = word
    return plane


def expand8(c):
    return (c << 2) | (c >> 6)


def expand_rgba8(word):
    return np.array([expand8((word >> (8 * k)) & 255) for k in range(4)], dtype=float)


def decode_rgba(words, fmt):
    """10-bit components of 32-bit texels, as the format defines them."""
    if fmt == RGB10A2:
        a2 = (words >> 30) & 3
        return np.stack([words & 1023, (words >> 10) & 1023, (words >> 20) & 1023,
                         a2 * 341], axis=-1).astype(float)
    return np.stack([expand8((words >> (8 * k)) & 255) for k in range(4)], axis=-1).astype(float)


def sample_positions(scene, layer, memory):
    """Panel positions (x, y) of each channel, shape (3, H, W) each."""
    height, width = scene["height"], scene["width"]
    yy, xx = np.mgrid[0:height, 0:width].astype(float)
    cx = xx + 0.5
    cy = yy + 0.5
    if not layer["mesh"]:
        return np.stack([cx] * 3), np.stack([cy] * 3)

    # vertex (i, j) sits at panel (16 i, 16 j)
    columns = width // 16 + 1
    rows = height // 16 + 1
    vertices = np.zeros((rows, columns, 6))
    for j in range(rows):
        for i in range(columns):
            for k in range(6):
                address = layer["mesh_base"] + (j * columns + i) * 32 + 4 * k
                vertices[j, i, k] = signed32(memory.get(address >> 2, 0)) / 65536.0
    gx = cx / 16
    gy = cy / 16
    i0 = np.floor(gx).astype(int)
    j0 = np.floor(gy).astype(int)
    ax = gx - i0
    ay = gy - j0
    blend = ((1 - ax) * (1 - ay))[..., None] * vertices[j0, i0] \
        + (ax * (1 - ay))[..., None] * vertices[j0, i0 + 1] \
        + ((1 - ax) * ay)[..., None] * vertices[j0 + 1, i0] \
        + (ax * ay)[..., None] * vertices[j0 + 1, i0 + 1]
    px = np.stack([blend[..., 2 * c] for c in range(3)])
    py = np.stack([blend[..., 2 * c + 1] for c in range(3)])
    return px, py


def homography(layer):
    h = layer["h"]
    fracs = [24, 24, 16, 24, 24, 16, 40, 40, 24]
    return np.array([h[k] / float(1 << fracs[k]) for k in range(9)]).reshape(3, 3)


def bilinear(plane, u, v, mode, cval=0.0):
    """Order-1 interpolation at texel coordinates, texel i centred at i + 0.5."""
    coords = np.stack([v.ravel() - 0.5, u.ravel() - 0.5])
    values = map_coordinates(plane, coords, order=1, mode=mode, cval=cval, prefilter=False)
    return values.reshape(u.shape)


def taps_inside(u, v, width, height):
    """Whether both taps of each axis lie inside a plane of width x height samples."""
    return (u >= 0.5) & (u <= width - 0.5) & (v >= 0.5) & (v <= height - 0.5)


def render_layer(scene, layer, memory):
    """Colour s (3, H, W), alpha a (3, H, W), in-bounds mask (H, W) and the sample positions
    (px, py, u, v, each (3, H, W)) of one layer."""
    height, width = scene["height"], scene["width"]
    fmt = layer["fmt"]
    border = expand_rgba8(layer["border"])
    ctx = scene["ctx"].get(layer["owner"], {"halted": 0, "fill": 0})

    # halted owner shows its fill colour
    if ctx["halted"]:
        fill = expand_rgba8(ctx["fill"])
        s = np.stack([np.full((height, width), fill[c]) for c in range(3)])
        a = np.full((3, height, width), fill[3])
        return s, a, np.ones((height, width), dtype=bool), None

    px, py = sample_positions(scene, layer, memory)
    h = homography(layer)
    big_x = h[0, 0] * px + h[0, 1] * py + h[0, 2]
    big_y = h[1, 0] * px + h[1, 1] * py + h[1, 2]
    big_w = h[2, 0] * px + h[2, 1] * py + h[2, 2]
    threshold = max(scene["w_thresh"] / float(1 << 24), 2.0 ** -34)
    is_border = big_w <= threshold
    safe_w = np.where(is_border, 1.0, big_w)
    u = big_x / safe_w
    v = big_y / safe_w

    # in bounds where every channel's taps lie inside the layer, chroma taps too
    tex_w, tex_h = layer["width"], layer["height"]
    inside = (big_w > threshold + W_MARGIN) & taps_inside(u, v, tex_w, tex_h)
    if fmt == YUV420:
        site_x, site_y = scene["yuv"][11:13]
        inside &= taps_inside((u + 0.5 * site_x) / 2, (v + 0.5 * site_y) / 2, (tex_w + 1) // 2,
                              (tex_h + 1) // 2)
    in_bounds = inside.all(axis=0)
    positions = (px, py, np.where(is_border, np.nan, u), np.where(is_border, np.nan, v))

    s = np.zeros((3, height, width))
    a = np.zeros((3, height, width))
    if fmt == YUV420:
        luma = read_plane(memory, layer["base"], layer["pitch"], tex_w, tex_h, 2) >> 6
        chroma_words = read_plane(memory, layer["chroma_base"], layer["pitch"], (tex_w + 1) // 2,
                                  (tex_h + 1) // 2, 4)
        cb = ((chroma_words >> 6) & 1023).astype(float)
        cr = ((chroma_words >> 22) & 1023).astype(float)
        m = np.array(scene["yuv"][0:9], dtype=float).reshape(3, 3) / 1024.0
        y_offset, c_offset, site_x, site_y = scene["yuv"][9:13]
        outside = is_border | (u < 0) | (u > tex_w) | (v < 0) | (v > tex_h)
        for c in range(3):
            y_val = bilinear(luma.astype(float), u[c], v[c], "nearest")
            uc = (u[c] + 0.5 * site_x) / 2
            vc = (v[c] + 0.5 * site_y) / 2
            cb_val = bilinear(cb, uc, vc, "nearest")
            cr_val = bilinear(cr, uc, vc, "nearest")
            value = (m[c, 0] * (y_val - y_offset) + m[c, 1] * (cb_val - c_offset)
                     + m[c, 2] * (cr_val - c_offset))
            s[c] = np.where(outside[c], border[c], np.clip(value, 0, 1023))
            a[c] = np.where(outside[c], border[3], 1023.0)
        return s, a, in_bounds, positions

    words = read_plane(memory, layer["base"], layer["pitch"], tex_w, tex_h, 4)
    texture = decode_rgba(words, fmt)
    for c in range(3):
        color = bilinear(texture[..., c], u[c], v[c], "grid-constant", border[c])
        alpha = bilinear(texture[..., 3], u[c], v[c], "grid-constant", border[3])
        s[c] = np.where(is_border[c], border[c], color)
        a[c] = np.where(is_border[c], border[3], alpha)
    return s, a, in_bounds, positions


def render_frame(scene, memory):
    """Float frame (3, H, W) after sharpen, its in-bounds mask and, per rendered layer,
    its index, coverage and sample positions."""
    height, width = scene["height"], scene["width"]
    yy, xx = np.mgrid[0:height, 0:width]
    d = np.stack([np.full((height, width), float((scene["bg"] >> (10 * c)) & 1023))
                  for c in range(3)])
    in_bounds = np.ones((height, width), dtype=bool)
    rendered = []

    # composite bottom to top
    for index in sorted(scene["layers"]):
        layer = scene["layers"][index]
        if not (layer["owner_valid"] and layer["enable"]):
            continue
        x0, y0, x1, y1 = layer["rect"]
        covered = (xx >= x0) & (xx < x1) & (yy >= y0) & (yy < y1)
        if not covered.any():
            continue
        s, a, layer_in_bounds, positions = render_layer(scene, layer, memory)
        rendered.append((index, covered, positions))
        over = np.minimum(1023.0, s + (1023.0 - a) / 1023.0 * d)
        d = np.where(covered[None], over, d)
        in_bounds &= ~covered | layer_in_bounds

    # sharpen with edge replication
    enable = scene["sharpen"][0]
    if enable:
        kernel = np.array(scene["sharpen"][1:10], dtype=float).reshape(3, 3)
        shift = scene["sharpen"][10] & 15
        d = np.stack([np.clip(correlate(d[c], kernel, mode="nearest") / (1 << shift), 0, 1023)
                      for c in range(3)])
        in_bounds = minimum_filter(in_bounds, size=3, mode="nearest")
    return d, in_bounds, rendered


def load_frame(path, width, height):
    words = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            token = line.strip()
            try:
                words.append(int(token, 16))
            except ValueError:
                raise SystemExit(f"{path}:{number}: unparsed frame line: {token!r}")
    if len(words) != width * height:
        raise SystemExit(f"{path}: {len(words)} pixels, expected {width * height}")
    frame = np.array(words, dtype=np.int64).reshape(height, width)
    return np.stack([(frame >> (10 * c)) & 1023 for c in range(3)]).astype(float)


def fixed_sample(scene, memory, layer, x, y, c):
    """Position and (u, v) of one sample in the specified integer arithmetic, in pixels and
    texels, taken from the scalar implementation beside the model's own tests."""
    checks = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "unit", "model")
    if checks not in sys.path:
        sys.path.insert(0, checks)
    from int_check import Eye
    eye = Eye(scene, memory)
    px, py = eye.position(layer, 2 * x + 1, 2 * y + 1, c)
    point = eye.texel_point(layer, px, py)
    uv = None if point is None else (point[0] / 1024.0, point[1] / 1024.0)
    return (px / 4096.0, py / 4096.0), uv


def describe_sample(scene, memory, index, positions, x, y, c):
    """One line on the sample of a layer behind a miss: both models' positions and taps."""
    layer = scene["layers"][index]
    if positions is None:
        return f"    layer {index}: owner halted, fill colour"
    px, py, u, v = (p[c, y, x] for p in positions)
    (fx, fy), fixed_uv = fixed_sample(scene, memory, layer, x, y, c)
    line = (f"    layer {index}: position float ({px:.4f}, {py:.4f}) fixed ({fx:.4f}, {fy:.4f}),")
    if np.isnan(u):
        return line + " border in the float model"
    i0, j0 = int(np.floor(u - 0.5)), int(np.floor(v - 0.5))
    inside = bool(taps_inside(u, v, layer["width"], layer["height"]))
    line += (f" texel float ({u:.4f}, {v:.4f})"
             f" fixed {'border' if fixed_uv is None else f'({fixed_uv[0]:.4f}, {fixed_uv[1]:.4f})'},"
             f" taps {i0}..{i0 + 1} x {j0}..{j0 + 1} {'inside' if inside else 'not all inside'}")
    return line


def compare(name, measured, expected, in_bounds, limit, describe):
    """Print the accuracy of each channel, the worst misses, and whether every target is met."""
    ok = True
    count = int(in_bounds.sum())
    print(f"{name}: {in_bounds.size} pixels, {count} in bounds")
    if count == 0:
        print(f"{name}: no in-bounds pixel, nothing measured")
        return False
    error = measured - expected
    for c in range(3):
        channel_error = np.abs(error[c][in_bounds])
        share = float((channel_error <= 1.0).mean())
        worst = float(channel_error.max())
        met = share >= TARGET_SHARE and worst <= TARGET_MAX
        ok &= met
        print(f"  {CHANNELS[c]}: {100 * share:.2f}% within 1 LSB (target {100 * TARGET_SHARE:.1f}%),"
              f" max error {worst:.3f} LSB (target {TARGET_MAX:.0f}){'' if met else '  MISSED'}")

    # print the worst misses first
    misses = [(abs(error[c, y, x]), c, int(y), int(x)) for y, x in zip(*np.nonzero(in_bounds))
              for c in range(3) if abs(error[c, y, x]) > 1.0]
    misses.sort(key=lambda miss: (-miss[0], miss[2], miss[3], miss[1]))
    for _, c, y, x in misses[:limit]:
        print(f"  miss ({x}, {y}) {CHANNELS[c]}: frame {int(measured[c, y, x])},"
              f" float {expected[c, y, x]:.3f}, error {error[c, y, x]:+.3f}")
        for line in describe(x, y, c):
            print(line)
    if len(misses) > limit:
        print(f"  {len(misses) - limit} more misses beyond 1 LSB not printed")
    outside = ~in_bounds
    if outside.any():
        print(f"  out of bounds, not counted: {int(outside.sum())} pixels,"
              f" max error {float(np.abs(error[:, outside]).max()):.3f} LSB")
    return ok


def main():
    parser = argparse.ArgumentParser(
        description="Compare a dumped frame with the floating-point model of its scene.")
    parser.add_argument("scene", help="scene file; its memory image is the .mem beside it")
    parser.add_argument("frame", help="frame dump")
    parser.add_argument("--limit", type=int, default=20, help="worst misses to print")
    args = parser.parse_args()

    name = os.path.splitext(os.path.basename(args.scene))[0]
    scene = parse_scene(args.scene)
    memory = load_memory(os.path.splitext(args.scene)[0] + ".mem")
    expected, in_bounds, rendered = render_frame(scene, memory)
    measured = load_frame(args.frame, scene["width"], scene["height"])

    # describe the covering layers of a missed pixel
    def describe(x, y, c):
        return [describe_sample(scene, memory, index, positions, x, y, c)
                for index, covered, positions in rendered if covered[y, x]]

    ok = compare(name, measured, expected, in_bounds, args.limit, describe)
    print(f"{name}: {'targets met' if ok else 'TARGET MISSED'}")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
