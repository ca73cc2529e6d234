"""Stereo test clips"""

import argparse
import subprocess
from dataclasses import dataclass
from pathlib import Path

import numpy as np

from . import fpformat as fp
from . import hexfile

VIEW_WIDTH = 320
VIEW_HEIGHT = 180
SOURCE_SIZE = "640x360"
KEYSTONE_LIMIT = 11.0 * VIEW_HEIGHT / 1080

SOURCES = {
    "testsrc2": "testsrc2=size={size}:rate=60",
    "mandelbrot": "mandelbrot=size={size}:rate=60",
    "smptehdbars": "smptehdbars=size={size}:rate=60",
    "life": "life=size={size}:rate=60:mold=10:ratio=0.3:seed=1",
}

PACKINGS = ("side-by-side", "top-bottom")


@dataclass
class Shift:
    """Known stereo geometry, in view pixels, given in right-view coordinates.

    The right view at (x, y) shows the left view at (x + d, y - v), with
    d = near + (far - near) y / (H - 1) and v = keystone sx sy, where sx and sy
    run from -1 to 1 across the view.
    """

    near: float = 6.0
    far: float = 2.0
    keystone: float = KEYSTONE_LIMIT

    def fields(self, x, y, width=VIEW_WIDTH, height=VIEW_HEIGHT):
        x = np.asarray(x, dtype=float)
        y = np.asarray(y, dtype=float)
        disparity = self.near + (self.far - self.near) * y / (height - 1)
        disparity = np.broadcast_to(disparity, np.broadcast(x, y).shape)
        across = 2.0 * x / (width - 1) - 1.0
        down = 2.0 * y / (height - 1) - 1.0
        vertical = self.keystone * across * down
        return disparity, vertical


def source_frames(source, frames, width=VIEW_WIDTH, height=VIEW_HEIGHT, size=SOURCE_SIZE):
    """Render frames of an ffmpeg test source scaled to one view, as uint8 (frames, H, W, 3)."""
    command = [
        "ffmpeg", "-nostdin", "-hide_banner", "-loglevel", "error",
        "-f", "lavfi", "-i", SOURCES[source].format(size=size),
        "-vf", f"scale={width}:{height}:flags=area",
        "-frames:v", str(frames), "-pix_fmt", "rgb24", "-f", "rawvideo", "pipe:1",
    ]
    raw = subprocess.run(command, check=True, capture_output=True).stdout
    expected = frames * width * height * 3
    if len(raw) != expected:
        raise RuntimeError(f"ffmpeg gave {len(raw)} bytes for {source}, expected {expected}")
    return np.frombuffer(raw, dtype=np.uint8).reshape(frames, height, width, 3)


def bilinear(image, x, y):
    """Sample an (H, W, C) image at real coordinates, clamping at the edges."""
    height, width = image.shape[:2]
    x = np.clip(x, 0.0, width - 1.0)
    y = np.clip(y, 0.0, height - 1.0)
    x0 = np.minimum(np.floor(x).astype(int), width - 2)
    y0 = np.minimum(np.floor(y).astype(int), height - 2)
    fx = (x - x0)[..., None]
    fy = (y - y0)[..., None]
    image = image.astype(float)
    top = image[y0, x0] * (1.0 - fx) + image[y0, x0 + 1] * fx
    bottom = image[y0 + 1, x0] * (1.0 - fx) + image[y0 + 1, x0 + 1] * fx
    return top * (1.0 - fy) + bottom * fy


def right_view(left, shift):
    """Make the right view of one (H, W, 3) left frame."""
    height, width = left.shape[:2]
    y, x = np.mgrid[0:height, 0:width].astype(float)
    disparity, vertical = shift.fields(x, y, width, height)
    sampled = bilinear(left, x + disparity, y - vertical)

    # round half up to 8 bits
    return np.clip(np.floor(sampled + 0.5), 0, 255).astype(np.uint8)


def halve(view, axis):
    """Average pixel pairs along one axis, rounding half up."""
    view = view.astype(np.uint16)
    if axis == 1:
        pairs = view[:, 0::2] + view[:, 1::2]
    else:
        pairs = view[0::2] + view[1::2]
    return ((pairs + 1) >> 1).astype(np.uint8)


def pack_frame(left, right, packing="side-by-side", half=False):
    """Frame-pack two views into an (H, W) array of 32-bit pixel words."""
    if packing not in PACKINGS:
        raise ValueError(f"unknown packing {packing}")
    axis = 1 if packing == "side-by-side" else 0
    if half:
        left, right = halve(left, axis), halve(right, axis)
    frame = np.concatenate([left, right], axis=axis).astype(np.uint32)

    # widen to 10-bit channels
    channels = frame << 2
    return (channels[..., 0] << 20) | (channels[..., 1] << 10) | channels[..., 2]


def unpack_frame(words):
    """Split 32-bit pixel words into an (H, W, 3) array of 10-bit channels."""
    words = np.asarray(words, dtype=np.uint32)
    return np.stack([(words >> 20) & 0x3FF, (words >> 10) & 0x3FF, words & 0x3FF], axis=-1)


def vertex_shifts(shift, columns, rows, step_x, step_y, width=VIEW_WIDTH, height=VIEW_HEIGHT):
    """Disparity and keystone at grid vertices, column-major, as warp words."""
    column, row = np.divmod(np.arange(columns * rows), rows)
    disparity, vertical = shift.fields(column * step_x, row * step_y, width, height)
    words = []
    for d, v in zip(disparity, vertical):
        words.append(fp.to_fixed(fp.from_float(float(d))[0], 12, 32)[0])
        words.append(fp.to_fixed(fp.from_float(float(v))[0], 12, 32)[0])
    return words


def make_clip(out_dir, source="testsrc2", frames=4, packing="side-by-side", half=False,
              shift=None, columns=32, rows=18):
    """Write a clip's packed frames and its vertex shifts as hex files. Returns the file names."""
    shift = shift or Shift()
    out_dir = Path(out_dir)
    print(f"clip {source}: {frames} frames, {packing}{' half' if half else ''}, "
          f"disparity {shift.near}..{shift.far}, keystone {shift.keystone:.3f}")
    lefts = source_frames(source, frames)

    names = []
    for index, left in enumerate(lefts):
        words = pack_frame(left, right_view(left, shift), packing, half)
        height, width = words.shape
        name = out_dir / f"{source}_frame{index:03d}.hex"
        header = f"{source} frame {index} {packing}{' half' if half else ''} {width}x{height} {{2'b00, R, G, B}}"
        hexfile.write_words(name, words.ravel(), header)
        names.append(name)
        print(f"  wrote {name.name}")

    step_x = (VIEW_WIDTH - 1) / (columns - 1)
    step_y = (VIEW_HEIGHT - 1) / (rows - 1)
    name = out_dir / f"{source}_shift.hex"
    header = (f"{source} disparity and vertical shift per vertex, {columns}x{rows} column-major, "
              f"step {step_x:.6f} {step_y:.6f}, s19.12")
    hexfile.write_words(name, vertex_shifts(shift, columns, rows, step_x, step_y), header)
    names.append(name)
    print(f"  wrote {name.name}")
    return names


def main():
    parser = argparse.ArgumentParser(description="Write a frame-packed stereo test clip.")
    parser.add_argument("out_dir")
    parser.add_argument("--source", choices=sorted(SOURCES), default="testsrc2")
    parser.add_argument("--frames", type=int, default=4)
    parser.add_argument("--packing", choices=PACKINGS, default="side-by-side")
    parser.add_argument("--half", action="store_true")
    parser.add_argument("--near", type=float, default=Shift.near)
    parser.add_argument("--far", type=float, default=Shift.far)
    parser.add_argument("--keystone", type=float, default=Shift.keystone)
    args = parser.parse_args()
    make_clip(args.out_dir, args.source, args.frames, args.packing, args.half,
              Shift(args.near, args.far, args.keystone))


if __name__ == "__main__":
    main()
