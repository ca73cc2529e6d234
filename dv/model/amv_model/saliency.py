"""Phase saliency and edge maps, in float64 and bit-accurate"""

from dataclasses import dataclass
from pathlib import Path

import numpy as np

from . import hexfile

STRIPES = 16
BOX_TAPS = 9
MAP_ONE = 1 << 16
MAP_MAX = MAP_ONE - 1
SALIENCY_UNIT = 8192
EDGE_UNIT = 1024


def quaternion_channels(rgb):
    """The two complex channels (M + RG i, BY + I i) of a still image.

    M, the motion channel, is zero for a single frame.
    """
    rgb = np.asarray(rgb, dtype=float)
    r, g, b = rgb[..., 0], rgb[..., 1], rgb[..., 2]
    red = r - (g + b) / 2
    green = g - (r + b) / 2
    blue = b - (r + g) / 2
    yellow = (r + g) / 2 - np.abs(r - g) / 2 - b
    intensity = (r + g + b) / 3
    first = 1j * (red - green)
    second = (blue - yellow) + 1j * intensity
    return first, second


def stripe_layout(height, stripes=STRIPES, margin=None):
    """Rows of each stripe, overlap margin and padded FFT length."""
    own = height // stripes
    if own * stripes != height:
        raise ValueError("image height must divide into the stripes")
    if margin is None:
        margin = -(-own // 6)
    length = 1 << (own + 2 * margin - 1).bit_length()
    return own, margin, length


def mirror_rows(rows, height):
    """Row indices mirrored at the image edge, the edge row repeated."""
    rows = np.asarray(rows)
    rows = np.where(rows < 0, -rows - 1, rows)
    return np.where(rows >= height, 2 * height - rows - 1, rows)


def phase_saliency(first, second):
    """Squared magnitude of the inverse of the phase-only spectrum.

    The transform runs rows forward, columns forward, columns inverse and
    rows inverse, on both channels.
    """
    spectrum_first = np.fft.fft(np.fft.fft(first, axis=1), axis=0)
    spectrum_second = np.fft.fft(np.fft.fft(second, axis=1), axis=0)
    magnitude = np.sqrt(np.abs(spectrum_first) ** 2
                        + np.abs(spectrum_second) ** 2)
    scale = np.divide(1.0, magnitude, out=np.zeros_like(magnitude),
                      where=magnitude > 0)
    back_first = np.fft.ifft(np.fft.ifft(spectrum_first * scale, axis=0),
                             axis=1)
    back_second = np.fft.ifft(np.fft.ifft(spectrum_second * scale, axis=0),
                              axis=1)
    return np.abs(back_first) ** 2 + np.abs(back_second) ** 2


def box_filter(image, taps=BOX_TAPS):
    """Separable mean over taps x taps, mirrored at the image edges."""
    half = taps // 2
    padded = np.pad(np.asarray(image, dtype=float), half, mode="symmetric")
    kernel = np.ones(taps) / taps
    rows = np.apply_along_axis(np.convolve, 1, padded, kernel, mode="valid")
    return np.apply_along_axis(np.convolve, 0, rows, kernel, mode="valid")


def saliency_raw(rgb, stripes=STRIPES, margin=None):
    """Stripe-wise phase saliency before filtering, one value a pixel."""
    first, second = quaternion_channels(rgb)
    height, width = first.shape
    own, margin, length = stripe_layout(height, stripes, margin)
    out = np.zeros((height, width))
    for stripe in range(stripes):
        top = stripe * own - margin
        rows = mirror_rows(np.arange(top, top + own + 2 * margin), height)

        # Zero-pad the stripe to the FFT length below its last row
        block_first = np.zeros((length, width), dtype=complex)
        block_second = np.zeros((length, width), dtype=complex)
        block_first[:len(rows)] = first[rows]
        block_second[:len(rows)] = second[rows]
        values = phase_saliency(block_first, block_second)
        out[stripe * own:(stripe + 1) * own] = values[margin:margin + own]
    return out


def normalize(image):
    """Scale to a peak of one; an all-zero image stays zero."""
    peak = float(np.max(image))
    return image / peak if peak > 0 else np.zeros_like(image)


def saliency_scale(height, width, stripes=STRIPES, margin=None):
    """Factor from squared magnitude to the unit's saliency S, 256 N."""
    length = stripe_layout(height, stripes, margin)[2]
    return 256.0 * (width * length)


def saliency_map(rgb, stripes=STRIPES, margin=None, normalized=False):
    """Box-filtered phase saliency of an analysis image.

    The result is in map units, where 1.0 is the sample word 65536, or
    scaled to a peak of one when normalized is set.
    """
    raw = saliency_raw(rgb, stripes, margin)
    scaled = raw * saliency_scale(*raw.shape, stripes, margin)
    smooth = box_filter(scaled) / SALIENCY_UNIT
    return normalize(smooth) if normalized else smooth


def sobel(luma):
    """Horizontal and vertical 3x3 Sobel responses, edges mirrored."""
    padded = np.pad(np.asarray(luma, dtype=float), 1, mode="symmetric")
    height, width = np.shape(luma)

    def at(dy, dx):
        return padded[1 + dy:1 + dy + height, 1 + dx:1 + dx + width]

    gx = (at(-1, 1) + 2 * at(0, 1) + at(1, 1)
          - at(-1, -1) - 2 * at(0, -1) - at(1, -1))
    gy = (at(1, -1) + 2 * at(1, 0) + at(1, 1)
          - at(-1, -1) - 2 * at(-1, 0) - at(-1, 1))
    return gx, gy


def alpha_max_beta_min(gx, gy, alpha=15 / 16, beta=15 / 32):
    """Magnitude estimate alpha max(|gx|, |gy|) + beta min(|gx|, |gy|)."""
    ax = np.abs(gx)
    ay = np.abs(gy)
    return alpha * np.maximum(ax, ay) + beta * np.minimum(ax, ay)


def edge_map(luma, approximation=None, normalized=False):
    """Sobel magnitude, exact or with (alpha, beta) of the estimate.

    The result is in map units, where 1.0 is a magnitude of 1024, or scaled
    to a peak of one when normalized is set.
    """
    gx, gy = sobel(luma)
    if approximation is None:
        magnitude = np.hypot(gx, gy)
    else:
        magnitude = alpha_max_beta_min(gx, gy, *approximation)
    return normalize(magnitude) if normalized else magnitude / EDGE_UNIT


def analysis_position(view_position, step):
    """Analysis coordinate of a view position, step in view pixels."""
    return (np.asarray(view_position, dtype=float) + 0.5) / step - 0.5


def sample_grid(image, grid_cols, grid_rows, grid_step, analysis_step):
    """Bilinear samples at the vertices, in vertex order c h + r.

    Vertex (c, r) lies at (c, r) times grid_step in view pixels, and
    analysis_step gives view pixels per analysis pixel, both as (x, y).
    Positions outside the image are clamped to its border.
    """
    image = np.asarray(image, dtype=float)
    height, width = image.shape
    columns = np.arange(grid_cols) * grid_step[0]
    rows = np.arange(grid_rows) * grid_step[1]
    ax = np.clip(analysis_position(columns, analysis_step[0]), 0, width - 1)
    ay = np.clip(analysis_position(rows, analysis_step[1]), 0, height - 1)
    x0 = np.minimum(np.floor(ax).astype(int), width - 2)
    y0 = np.minimum(np.floor(ay).astype(int), height - 2)
    fx = (ax - x0)[:, None]
    fy = (ay - y0)[None, :]
    x0 = x0[:, None]
    y0 = y0[None, :]
    values = ((1 - fx) * (1 - fy) * image[y0, x0]
              + fx * (1 - fy) * image[y0, x0 + 1]
              + (1 - fx) * fy * image[y0 + 1, x0]
              + fx * fy * image[y0 + 1, x0 + 1])
    return values.reshape(-1)


def map_words(values):
    """Map samples as 16-bit fractions, truncated and held below one."""
    return np.clip(np.floor(np.asarray(values) * MAP_ONE), 0,
                   MAP_MAX).astype(np.int64)


def grid_maps(rgb, luma, grid_cols, grid_rows, grid_step, analysis_step,
              approximation=None):
    """Saliency and edge samples per vertex in map units."""
    salient = sample_grid(saliency_map(rgb), grid_cols, grid_rows, grid_step,
                          analysis_step)
    edges = sample_grid(edge_map(luma, approximation), grid_cols, grid_rows,
                        grid_step, analysis_step)
    return salient, edges


# Bit-accurate saliency and edges

FFT_W = 22
FFT_STAGES = 9
FFT_MAX = 1 << 9
TWIDDLE_FRAC = 16
PHASE_FRAC = 20
SEED_FIRST = 64
SEED_LAST = 255
SALIENCY_MAX = (1 << 20) - 1
SALIENCY_SCALE = 103563
EDGE_SCALE = 16
GRID_FRAC = 8
GRID_ONE = 1 << GRID_FRAC
RECIP_SHIFT = 28
MAP_SALIENCY_LSB = 0
MAP_EDGE_LSB = 16
MAP_WRITE_W = 47
MAP_VERTEX_LSB = 32
FFT_WORD_W = 2 * FFT_W
LENGTH_CODES = {512: 0, 256: 1, 32: 2, 16: 3}


def rnd(value, shift):
    """Round half up by shift bits, arithmetic shift."""
    return (value + (1 << (shift - 1))) >> shift


def _half_up(value):
    return int(np.floor(value + 0.5))


TWIDDLE_COS = np.array([_half_up(65536 * np.cos(2 * np.pi * j / FFT_MAX))
                        for j in range(FFT_MAX // 2)], dtype=np.int64)
TWIDDLE_SIN = np.array([_half_up(65536 * np.sin(2 * np.pi * j / FFT_MAX))
                        for j in range(FFT_MAX // 2)], dtype=np.int64)


def _seed(index):
    """floor(2^16 / sqrt((index + 1/2) / 64) + 1/2), found exactly."""
    value = _half_up(524288 / np.sqrt(index + 0.5))

    # Correct a float rounding at the half: n is right when
    # (2n - 1)^2 (2i + 1) <= 2^41 < (2n + 1)^2 (2i + 1)
    limit = 8 * 524288 ** 2
    while (2 * value - 1) ** 2 * (2 * index + 1) > limit:
        value -= 1
    while (2 * value + 1) ** 2 * (2 * index + 1) <= limit:
        value += 1
    return value


SEED_TABLE = np.zeros(SEED_LAST + 1, dtype=np.int64)
SEED_TABLE[SEED_FIRST:] = [_seed(index)
                           for index in range(SEED_FIRST, SEED_LAST + 1)]


@dataclass
class SaliencyConfig:
    """Register fields that the saliency unit reads."""

    small: bool = True
    step_x: int = 5120
    step_y: int = 5120
    grid_cols: int = 32
    grid_rows: int = 18
    grid_step_x: int = 2560
    grid_step_y: int = 2560

    @property
    def size(self):
        return (256, 144) if self.small else (512, 288)

    @property
    def layout(self):
        """Own rows O, margin M and stripe height SL."""
        return (9, 2, 16) if self.small else (18, 3, 32)

    def registers(self):
        return {
            "IN_FORMAT": int(self.small) << 2,
            "ANA_STEP": self.step_x | self.step_y << 16,
            "GRID_SIZE": self.grid_cols | self.grid_rows << 16,
            "GRID_STEP": self.grid_step_x | self.grid_step_y << 16,
        }

    @classmethod
    def from_registers(cls, words):
        def word(name):
            return words.get(name, 0)
        return cls(small=bool(word("IN_FORMAT") >> 2 & 1),
                   step_x=word("ANA_STEP") & 0xFFFF,
                   step_y=word("ANA_STEP") >> 16 & 0xFFFF,
                   grid_cols=word("GRID_SIZE") & 0xFF,
                   grid_rows=word("GRID_SIZE") >> 16 & 0x7F,
                   grid_step_x=word("GRID_STEP") & 0xFFFF,
                   grid_step_y=word("GRID_STEP") >> 16 & 0xFFFF)


def bit_reverse(index, bits):
    """Index with its low bits reversed."""
    return int(format(index, f"0{bits}b")[::-1], 2) if bits else 0


def _check_width(*parts):
    for part in parts:
        if part.size and (part.min() < -(1 << (FFT_W - 1))
                          or part.max() >= 1 << (FFT_W - 1)):
            raise OverflowError("FFT part beyond 22 bits")


def fft_core(real, imag, inverse=False, halve=False):
    """amv_fft on the last axis: natural order in, bit-reversed order out.

    Parts are integer arrays. Position k of the result holds bin rev(k).
    """
    real = np.array(real, dtype=np.int64)
    imag = np.array(imag, dtype=np.int64)
    if inverse:
        real, imag = imag, real
    length = real.shape[-1]
    bits = length.bit_length() - 1
    if length != 1 << bits or length > FFT_MAX:
        raise ValueError(f"unsupported FFT length {length}")
    _check_width(real, imag)
    lead = real.shape[:-1]
    for stage in range(FFT_STAGES - bits, FFT_STAGES):
        span = (FFT_MAX // 2) >> stage
        shape = lead + (length // (2 * span), 2, span)
        xr = real.reshape(shape)
        xi = imag.reshape(shape)
        sum_r = xr[..., 0, :] + xr[..., 1, :]
        sum_i = xi[..., 0, :] + xi[..., 1, :]
        diff_r = xr[..., 0, :] - xr[..., 1, :]
        diff_i = xi[..., 0, :] - xi[..., 1, :]
        if halve:
            sum_r, sum_i = rnd(sum_r, 1), rnd(sum_i, 1)
            diff_r, diff_i = rnd(diff_r, 1), rnd(diff_i, 1)

        # Twiddle W(p << s) on the lower output
        angle = np.arange(span) << stage
        cos = TWIDDLE_COS[angle]
        sin = TWIDDLE_SIN[angle]
        low_r = rnd(diff_r * cos + diff_i * sin, TWIDDLE_FRAC)
        low_i = rnd(diff_i * cos - diff_r * sin, TWIDDLE_FRAC)
        real = np.stack([sum_r, low_r], axis=-2).reshape(lead + (length,))
        imag = np.stack([sum_i, low_i], axis=-2).reshape(lead + (length,))
        _check_width(real, imag)
    if inverse:
        real, imag = imag, real
    return real, imag


def natural_order(real, imag):
    """Bins in natural order from the core's bit-reversed output."""
    length = real.shape[-1]
    bits = length.bit_length() - 1
    order = [bit_reverse(index, bits) for index in range(length)]
    return real[..., order], imag[..., order]


def fft_run(real, imag, inverse=False, halve=False, axis=-1):
    """One run of the core over an axis, results in natural bin order."""
    real = np.moveaxis(np.asarray(real), axis, -1)
    imag = np.moveaxis(np.asarray(imag), axis, -1)
    out_r, out_i = natural_order(*fft_core(real, imag, inverse, halve))
    return np.moveaxis(out_r, -1, axis), np.moveaxis(out_i, -1, axis)


def fixed_channels(rgb8):
    """Integer channels (re0, im0, re1, im1), six times the quaternion."""
    rgb8 = np.asarray(rgb8, dtype=np.int64)
    r, g, b = rgb8[..., 0], rgb8[..., 1], rgb8[..., 2]
    zero = np.zeros_like(r)
    return (zero, 9 * (r - g),
            12 * b - 6 * r - 6 * g + 3 * np.abs(r - g), 2 * (r + g + b))


def phase_normalize(a0, b0, a1, b1):
    """Phase spectrum parts, scaled by 2^20, of the two channel spectra."""
    parts = [np.asarray(part, dtype=np.int64) for part in (a0, b0, a1, b1)]
    m = sum(part * part for part in parts)
    positive = m > 0
    safe = np.where(positive, m, 1)
    _, exponent = np.frexp(safe.astype(np.float64))
    lead = exponent.astype(np.int64) - 1
    e = lead >> 1
    up = np.maximum(16 - 2 * e, 0)
    down = np.maximum(2 * e - 16, 0)
    g = (safe << up) >> down
    y0 = SEED_TABLE[g >> 10]
    q = (y0 * y0) >> 16
    t = (q * g) >> 16
    y1 = (y0 * (3 * 65536 - t)) >> 17
    left = np.maximum(4 - e, 0)
    right = np.maximum(e - 4, 0)
    out = []
    for part in parts:
        product = part * y1
        rounded = (product + np.where(right > 0, 1 << np.maximum(right - 1, 0),
                                      0)) >> right
        value = np.where(e <= 4, product << left, rounded)
        out.append(np.where(positive, value, 0))
    return tuple(out)


def mirror_index(index, size):
    """mir(): -t - 1 below zero, 2 size - t - 1 at or above size."""
    index = np.asarray(index)
    index = np.where(index < 0, -index - 1, index)
    return np.where(index >= size, 2 * size - index - 1, index)


def stripe_fixed(channels, stripe, cfg):
    """Saliency S of the own rows of one stripe, [O, AW]."""
    width, height = cfg.size
    own, margin, length = cfg.layout
    filled = own + 2 * margin
    lines = mirror_index(stripe * own - margin + np.arange(filled), height)
    bits = (width * length).bit_length() - 1

    # Run 1: rows forward, filled rows only
    spectra = []
    for real_part, imag_part in (channels[:2], channels[2:]):
        real = np.zeros((length, width), dtype=np.int64)
        imag = np.zeros((length, width), dtype=np.int64)
        real[:filled], imag[:filled] = fft_run(real_part[lines],
                                               imag_part[lines])

        # Run 2: columns forward, halving
        spectra.append(fft_run(real, imag, halve=True, axis=0))

    # Phase normalization
    (a0, b0), (a1, b1) = spectra
    p0r, p0i, p1r, p1i = phase_normalize(a0, b0, a1, b1)

    # Runs 3 and 4: columns and own rows inverse, halving
    total = np.zeros((own, width), dtype=np.int64)
    for real, imag in ((p0r, p0i), (p1r, p1i)):
        real, imag = fft_run(real, imag, inverse=True, halve=True, axis=0)
        rows = slice(margin, margin + own)
        real, imag = fft_run(real[rows], imag[rows], inverse=True, halve=True)
        total += real * real + imag * imag
    return np.minimum(total >> (32 - bits), SALIENCY_MAX)


def saliency_fixed(rgb8, cfg):
    """Stripe saliency S of a whole analysis view, [AH, AW]."""
    channels = fixed_channels(rgb8)
    own = cfg.layout[0]
    return np.concatenate([stripe_fixed(channels, stripe, cfg)
                           for stripe in range(STRIPES)])[:STRIPES * own]


def sobel_fixed(luma8):
    """Edge value E = (30 max + 15 min) >> 3 of the Sobel gradients."""
    padded = np.pad(np.asarray(luma8, dtype=np.int64), 1, mode="symmetric")
    height, width = np.shape(luma8)

    def at(dy, dx):
        return padded[1 + dy:1 + dy + height, 1 + dx:1 + dx + width]

    gx = (at(-1, 1) + 2 * at(0, 1) + at(1, 1)
          - at(-1, -1) - 2 * at(0, -1) - at(1, -1))
    gy = (at(1, -1) + 2 * at(1, 0) + at(1, 1)
          - at(-1, -1) - 2 * at(-1, 0) - at(-1, 1))
    ax = np.abs(gx)
    ay = np.abs(gy)
    return (30 * np.maximum(ax, ay) + 15 * np.minimum(ax, ay)) >> 3


def box_fixed(values, taps=BOX_TAPS):
    """Exact 9x9 sums with lines and columns mirrored at the edges."""
    half = taps // 2
    padded = np.pad(np.asarray(values, dtype=np.int64), half,
                    mode="symmetric")
    height, width = np.shape(values)
    rows = sum(padded[:, dx:dx + width] for dx in range(taps))
    return sum(rows[dy:dy + height] for dy in range(taps))


def grid_positions(count, grid_step, step, size):
    """(x0, fx) of vertices 0 .. count - 1 along one axis."""
    recip = (1 << RECIP_SHIFT) // step
    index = np.arange(count, dtype=np.int64)
    position = ((index * grid_step + 128) * recip) >> 16
    position = np.clip(position - 128, 0, GRID_ONE * (size - 1))
    base = np.minimum(position >> GRID_FRAC, size - 2)
    return base, position - GRID_ONE * base


def sample_fixed(values, cfg):
    """Q of every vertex, [GW, GH]."""
    values = np.asarray(values, dtype=np.int64)
    width, height = cfg.size
    x0, fx = grid_positions(cfg.grid_cols, cfg.grid_step_x, cfg.step_x, width)
    y0, fy = grid_positions(cfg.grid_rows, cfg.grid_step_y, cfg.step_y,
                            height)
    fx = fx[:, None]
    fy = fy[None, :]

    def across(lines):
        return rnd(values[lines[None, :], x0[:, None]] * (GRID_ONE - fx)
                   + values[lines[None, :], x0[:, None] + 1] * fx, 8)

    return rnd(across(y0) * (GRID_ONE - fy) + across(y0 + 1) * fy, 8)


@dataclass
class SaliencyResult:
    """Intermediate and final values of one view."""

    saliency: np.ndarray
    edge: np.ndarray
    box: np.ndarray
    sample_box: np.ndarray
    sample_edge: np.ndarray
    map_saliency: np.ndarray
    map_edge: np.ndarray

    def writes(self):
        """(vertex, {edge, saliency}) in write order, rows r then c."""
        cols, rows = self.map_saliency.shape
        return [(c * rows + r, int(self.map_edge[c, r]) << MAP_EDGE_LSB
                 | int(self.map_saliency[c, r]))
                for r in range(rows) for c in range(cols)]

    def words(self):
        """{edge, saliency} per vertex c h + r."""
        return (self.map_edge.reshape(-1) << MAP_EDGE_LSB
                | self.map_saliency.reshape(-1))


def view_fixed(rgb8, luma8, cfg):
    """Every step of the unit for one view."""
    salient = saliency_fixed(rgb8, cfg)
    edge = sobel_fixed(luma8)
    box = box_fixed(salient)
    sample_box = sample_fixed(box, cfg)
    sample_edge = sample_fixed(edge, cfg)
    return SaliencyResult(
        salient, edge, box, sample_box, sample_edge,
        np.minimum((sample_box * SALIENCY_SCALE) >> 20, MAP_MAX),
        np.minimum(EDGE_SCALE * sample_edge, MAP_MAX))


def apix_views(words, cfg):
    """(rgb8, luma8) of both views from AMV_APIX records in stream order."""
    width, height = cfg.size
    words = np.asarray(words, dtype=np.int64).reshape(height, 2, width)
    out = []
    for view in range(2):
        view_words = words[:, view]
        rgb8 = np.stack([view_words >> 16 & 255, view_words >> 8 & 255,
                         view_words & 255], axis=-1)
        out.append((rgb8, view_words >> 24 & 255))
    return out


def analysis_views(rgb8, luma8=None):
    """AMV_APIX records of two analysis views in stream order."""
    out = []
    height, width = rgb8[0].shape[:2]
    for b in range(height):
        for view in range(2):
            pixels = np.asarray(rgb8[view][b], dtype=np.int64)
            if luma8 is None:
                luma = (77 * pixels[:, 0] + 150 * pixels[:, 1]
                        + 29 * pixels[:, 2] + 128) >> 8
            else:
                luma = np.asarray(luma8[view][b], dtype=np.int64)
            words = (pixels[:, 2] | pixels[:, 1] << 8 | pixels[:, 0] << 16
                     | luma << 24 | view << 34)
            words[0] |= int(b == 0) << 32
            words[-1] |= 1 << 33
            out += words.tolist()
    return out


def test_image(seed, cfg, patches=12):
    """8-bit RGB analysis view: noisy shading with a few coloured patches."""
    rng = np.random.default_rng(seed)
    width, height = cfg.size
    ys, xs = np.mgrid[0:height, 0:width]
    shade = 110 + 30 * np.sin(xs / 19.0) * np.cos(ys / 13.0)
    rgb = shade[..., None] + rng.normal(0.0, 12.0, (height, width, 3))
    for _ in range(patches):
        x0 = int(rng.integers(0, width - 8))
        y0 = int(rng.integers(0, height - 8))
        size = int(rng.integers(4, 24))
        rgb[y0:y0 + size, x0:x0 + size] = rng.integers(0, 256, 3)
    return np.clip(np.rint(rgb), 0, 255).astype(np.int64)


def _write_meta(path, values):
    Path(path).write_text(" ".join(str(int(value)) for value in values)
                          + "\n")


def write_saliency_files(folder, seed, cfg=None, blank=False):
    """AMV_APIX stream in, and every intermediate of both views.

    Arrays are written view 0 then view 1, row by row. writes_left.hex and
    writes_right.hex hold {vertex[14:0], edge[15:0], saliency[15:0]} in write
    order. meta.txt: IN_FORMAT, ANA_STEP, GRID_SIZE, GRID_STEP, pixels and
    writes per view, in decimal.
    """
    cfg = cfg or SaliencyConfig()
    folder = Path(folder)
    views = [test_image(seed, cfg), test_image(seed + 1000, cfg)]
    if blank:
        views = [np.full_like(view, 128) for view in views]
    lumas = [(77 * view[..., 0] + 150 * view[..., 1] + 29 * view[..., 2]
              + 128) >> 8 for view in views]
    results = [view_fixed(rgb8, luma8, cfg)
               for rgb8, luma8 in zip(views, lumas)]

    hexfile.write_words(folder / "apix.hex", analysis_views(views, lumas),
                        "view eol sof luma[7:0] rgb[23:0]", 35)
    for name, attribute, width in (("saliency", "saliency", 20),
                                   ("edge", "edge", 13), ("box", "box", 27)):
        words = np.concatenate([getattr(result, attribute).reshape(-1)
                                for result in results])
        hexfile.write_words(folder / f"{name}.hex", words.tolist(),
                            f"{name} per pixel, view 0 then 1", width)
    for name, result in zip(("left", "right"), results):
        hexfile.write_words(folder / f"writes_{name}.hex",
                            [vertex << MAP_VERTEX_LSB | word
                             for vertex, word in result.writes()],
                            "vertex[14:0] edge[15:0] saliency[15:0]",
                            MAP_WRITE_W)
    regs = cfg.registers()
    _write_meta(folder / "meta.txt",
                (regs["IN_FORMAT"], regs["ANA_STEP"], regs["GRID_SIZE"],
                 regs["GRID_STEP"], views[0].shape[0] * views[0].shape[1],
                 cfg.grid_cols * cfg.grid_rows))
    peak = max(int(result.map_saliency.max()) for result in results)
    print(f"saliency vectors: {cfg.size[0]}x{cfg.size[1]}, grid "
          f"{cfg.grid_cols}x{cfg.grid_rows}, peak saliency sample {peak}")
    return results


# length, inverse, halving, transforms
FFT_CASES = [
    (512, False, False, 3),
    (32, False, True, 12),
    (32, True, True, 12),
    (512, True, True, 3),
    (256, False, False, 3),
    (16, False, True, 16),
    (256, True, True, 2),
    (16, True, True, 16),
]


def _fft_word(real, imag):
    mask = (1 << FFT_W) - 1
    return (int(real) & mask) << FFT_W | (int(imag) & mask)


def fft_stimulus(rng, length, inverse, halving, number):
    """Integer points of one transform: noise, a tone or a constant."""
    amplitude = 3400 if not halving else (1 << 19 if inverse else 1 << 20)
    scale = amplitude / np.sqrt(2.0)
    points = (rng.uniform(-scale, scale, length)
              + 1j * rng.uniform(-scale, scale, length))
    if number % 3 == 1:
        tone = np.exp(2j * np.pi * 5 * np.arange(length) / length)
        points = 0.3 * points + 0.7 * amplitude * tone
    if number % 3 == 2 and not inverse:
        points = np.full(length, complex(0.6 * amplitude, -0.6 * amplitude))
    return np.rint(points.real).astype(np.int64), \
        np.rint(points.imag).astype(np.int64)


def write_fft_files(folder, seed, cases=None):
    """Exact amv_fft vectors: fft_in.hex and fft_expected.hex hold
    {re[21:0], im[21:0]}, the output in the core's bit-reversed order, and
    fft_cases.hex {length code, inverse, halving, transforms} per case."""
    folder = Path(folder)
    rng = np.random.default_rng(seed)
    inputs = []
    expected = []
    config = []
    for length, inverse, halving, count in cases or FFT_CASES:
        config.append(LENGTH_CODES[length] << 20 | int(inverse) << 19
                      | int(halving) << 18 | count)
        for number in range(count):
            real, imag = fft_stimulus(rng, length, inverse, halving, number)
            out_r, out_i = fft_core(real, imag, inverse, halving)
            inputs += [_fft_word(r, i) for r, i in zip(real, imag)]
            expected += [_fft_word(r, i) for r, i in zip(out_r, out_i)]
    hexfile.write_words(folder / "fft_in.hex", inputs, "fft_in.hex",
                        FFT_WORD_W)
    hexfile.write_words(folder / "fft_expected.hex", expected,
                        "fft_expected.hex", FFT_WORD_W)
    hexfile.write_words(folder / "fft_cases.hex", config,
                        "length code, inverse, halve, frames", 24)
    print(f"fft vectors: {len(inputs)} points in {len(config)} cases")


def phase_stimulus(seed, count):
    """Spectrum points (a0, b0, a1, b1) over every exponent, zero included."""
    rng = np.random.default_rng(seed)
    parts = rng.integers(-(1 << 21), 1 << 21, (4, count))
    parts >>= rng.integers(0, 22, count)
    parts[:, :4] = 0
    parts[0, 1] = 1
    parts[3, 2] = -(1 << 21)
    parts[:, 3] = (1 << 21) - 1
    return parts


def write_phase_files(folder, seed, count=4096):
    """Phase normalization vectors: phase_in.hex and phase_out.hex hold
    {a0, b0, a1, b1} as 22-bit parts, a0 in the top bits."""
    folder = Path(folder)
    parts = phase_stimulus(seed, count)
    out = phase_normalize(*parts)
    mask = (1 << FFT_W) - 1

    def pack(values):
        return [(int(a) & mask) << 66 | (int(b) & mask) << 44
                | (int(c) & mask) << 22 | (int(d) & mask)
                for a, b, c, d in zip(*values)]

    hexfile.write_words(folder / "phase_in.hex", pack(parts),
                        "a0 b0 a1 b1, 22 bits each", 88)
    hexfile.write_words(folder / "phase_out.hex", pack(out),
                        "phase parts scaled by 2^20, 22 bits each", 88)
    print(f"phase vectors: {count} points")
