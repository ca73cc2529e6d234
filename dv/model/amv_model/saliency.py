"""Phase saliency and edge maps in float64"""

import numpy as np

STRIPES = 16
BOX_TAPS = 9
MAP_ONE = 1 << 16
MAP_MAX = MAP_ONE - 1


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


def saliency_map(rgb, stripes=STRIPES, margin=None, normalized=True):
    """Box-filtered phase saliency of an analysis image."""
    smooth = box_filter(saliency_raw(rgb, stripes, margin))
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


def edge_map(luma, approximation=None, normalized=True):
    """Sobel magnitude, exact or with (alpha, beta) of the estimate."""
    gx, gy = sobel(luma)
    if approximation is None:
        magnitude = np.hypot(gx, gy)
    else:
        magnitude = alpha_max_beta_min(gx, gy, *approximation)
    return normalize(magnitude) if normalized else magnitude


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
    """Saliency and edge samples per vertex, as floats in [0, 1]."""
    salient = sample_grid(saliency_map(rgb), grid_cols, grid_rows, grid_step,
                          analysis_step)
    edges = sample_grid(edge_map(luma, approximation), grid_cols, grid_rows,
                        grid_step, analysis_step)
    return salient, edges
