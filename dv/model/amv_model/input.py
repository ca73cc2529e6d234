"""Input unit: frame stream, line checks, unpacking and scaling"""

from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

from . import hexfile

# Analysis image sizes
FULL_SIZE = (512, 288)
SMALL_SIZE = (256, 144)

# Frame reader
BEAT_BYTES = 32
BEAT_PIXELS = 8
BURST_MAX = 16
PAGE_BEATS = 128
ADDR_MASK = (1 << 40) - 1
BEAT_MASK = ADDR_MASK & ~(BEAT_BYTES - 1)

# Pixel word {2'b0, R, G, B}
CHANNEL_W = 10
CHANNEL_MAX = (1 << CHANNEL_W) - 1
PIXEL_W = 32
PIXEL_MASK = (1 << PIXEL_W) - 1

# Unpack record
UNPACK_W = 54
UNPACK_X_LSB = 30
UNPACK_Y_LSB = 41
UNPACK_VIEW_BIT = 52
UNPACK_SOF_BIT = 53
COORD_W = 11

# Analysis pixel record
APIX_W = 35
APIX_LUMA_LSB = 24
APIX_SOF_BIT = 32
APIX_EOL_BIT = 33
APIX_VIEW_BIT = 34

# Thumbnail record
THUMB_W = 23
THUMB_C_LSB = 8
THUMB_R_LSB = 16

# Scaler arithmetic
POSITION_FRAC = 12
HALF_PIXEL = 1 << (POSITION_FRAC - 1)
WEIGHT_ONE = 256
OUT_MAX = 255
UNIT_16 = 1 << 16

# Stream input words {tlast, tuser, tdata} and frame stream words {eol, sof, data}
STREAM_W = 34
STREAM_USER_BIT = 32
STREAM_LAST_BIT = 33
FRAME_SOF_BIT = 32
FRAME_EOL_BIT = 33


def _field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


@dataclass
class InputConfig:
    """Register fields that the input unit reads."""

    view_w: int = 320
    view_h: int = 180
    top_bottom: bool = False
    half: bool = False
    small: bool = True
    step_x: int = 5120
    step_y: int = 5120
    grid_cols: int = 32
    grid_rows: int = 18
    recip_x: int = 6553
    recip_y: int = 6553
    address: int = 0x10_0000
    stride: int = 2560

    @property
    def size(self):
        return SMALL_SIZE if self.small else FULL_SIZE

    def registers(self):
        """Register words by name."""
        return {
            "IN_SIZE": self.view_w | self.view_h << 16,
            "IN_FORMAT": (int(self.top_bottom) | int(self.half) << 1
                          | int(self.small) << 2),
            "ANA_STEP": self.step_x | self.step_y << 16,
            "GRID_SIZE": self.grid_cols | self.grid_rows << 16,
            "GRID_RECIP": self.recip_x | self.recip_y << 16,
            "DESC_IN_LO": self.address & PIXEL_MASK,
            "DESC_IN_HI": self.address >> 32 & 0xFF,
            "DESC_IN_STRIDE": self.stride & PIXEL_MASK,
        }

    @classmethod
    def from_registers(cls, words):
        """Fields from register words by name; absent words read as zero."""
        def word(name):
            return words.get(name, 0)
        return cls(
            view_w=_field(word("IN_SIZE"), 0, COORD_W),
            view_h=_field(word("IN_SIZE"), 16, COORD_W),
            top_bottom=bool(word("IN_FORMAT") & 1),
            half=bool(word("IN_FORMAT") >> 1 & 1),
            small=bool(word("IN_FORMAT") >> 2 & 1),
            step_x=_field(word("ANA_STEP"), 0, 16),
            step_y=_field(word("ANA_STEP"), 16, 16),
            grid_cols=_field(word("GRID_SIZE"), 0, 8),
            grid_rows=_field(word("GRID_SIZE"), 16, 7),
            recip_x=_field(word("GRID_RECIP"), 0, 16),
            recip_y=_field(word("GRID_RECIP"), 16, 16),
            address=word("DESC_IN_LO") | _field(word("DESC_IN_HI"), 0, 8) << 32,
            stride=word("DESC_IN_STRIDE"))


# Pixel words

def pixel_words(rgb):
    """32-bit pixels {2'b0, R, G, B} of an [..., 3] array of 10-bit values."""
    rgb = np.asarray(rgb, dtype=np.int64)
    return (rgb[..., 0] << 20) | (rgb[..., 1] << 10) | rgb[..., 2]


def pixel_rgb(words):
    """[..., 3] array of 10-bit R, G and B from 32-bit pixels."""
    words = np.asarray(words, dtype=np.int64)
    return np.stack([(words >> 20) & CHANNEL_MAX, (words >> 10) & CHANNEL_MAX,
                     words & CHANNEL_MAX], axis=-1)


@dataclass
class StreamPixel:
    """One pixel of the frame stream."""

    data: int
    sof: bool = False
    eol: bool = False

    def encode(self):
        return (self.data & PIXEL_MASK | int(self.sof) << FRAME_SOF_BIT
                | int(self.eol) << FRAME_EOL_BIT)


def frame_stream(left, right):
    """Frame stream of two views of 32-bit pixels, indexed [row, column]."""
    left = np.asarray(left, dtype=np.int64)
    right = np.asarray(right, dtype=np.int64)
    height, width = left.shape
    out = []
    for y in range(height):
        line = left[y].tolist() + right[y].tolist()
        for p, data in enumerate(line):
            out.append(StreamPixel(data, y == 0 and p == 0, p == 2 * width - 1))
    return out


# Frame reader

def segments(cfg):
    """Memory segments of the frame stream in order, as (address, pixels)."""
    base = cfg.address & BEAT_MASK
    stride = cfg.stride & PIXEL_MASK & ~(BEAT_BYTES - 1)
    out = []
    for y in range(cfg.view_h):
        if cfg.top_bottom:
            out.append(((base + y * stride) & ADDR_MASK, cfg.view_w))
            out.append(((base + (cfg.view_h + y) * stride) & ADDR_MASK,
                        cfg.view_w))
        else:
            out.append(((base + y * stride) & ADDR_MASK, 2 * cfg.view_w))
    return out


def burst_split(address, beats):
    """INCR bursts of one segment as (address, beats), never across 4 KB."""
    out = []
    while beats:
        length = min(BURST_MAX, beats, PAGE_BEATS - (address >> 5 & 127))
        out.append((address, length))
        address = (address + BEAT_BYTES * length) & ADDR_MASK
        beats -= length
    return out


def reader_bursts(cfg):
    """Read bursts of one engine in issue order, as (address, beats)."""
    out = []
    for address, pixels in segments(cfg):
        out += burst_split(address, -(-pixels // BEAT_PIXELS))
    return out


def frame_memory(left, right, cfg):
    """DRAM beats {address: 256-bit word} of a packed frame.

    left and right hold 32-bit pixels indexed [row, column]. Pixels past the
    end of a segment in its last beat are filled with a marker pattern, so a
    reader that does not drop them is caught.
    """
    left = np.asarray(left, dtype=np.int64)
    right = np.asarray(right, dtype=np.int64)
    rows = []
    for y in range(cfg.view_h):
        if cfg.top_bottom:
            rows += [left[y].tolist(), right[y].tolist()]
        else:
            rows.append(left[y].tolist() + right[y].tolist())
    memory = {}
    for (address, pixels), values in zip(segments(cfg), rows):
        beats = -(-pixels // BEAT_PIXELS)
        padded = values + [0x3ADE_0000 | index
                           for index in range(beats * BEAT_PIXELS - pixels)]
        for beat in range(beats):
            word = 0
            for index in range(BEAT_PIXELS):
                word |= (padded[BEAT_PIXELS * beat + index] & PIXEL_MASK) \
                    << (PIXEL_W * index)
            memory[(address + BEAT_BYTES * beat) & ADDR_MASK] = word
    return memory


@dataclass
class ReaderResult:
    stream: list
    bursts: list
    truncated: bool


def read_frame(memory, cfg, error_beats=()):
    """Frame stream that one read engine hands out, and its bursts.

    A beat at an address in error_beats returns an error response and
    delivers zero pixels. Beats missing from memory read as zero.
    """
    errors = set(error_beats)
    pixels = []
    truncated = False
    for address, count in segments(cfg):
        values = []
        for beat in range(-(-count // BEAT_PIXELS)):
            beat_address = (address + BEAT_BYTES * beat) & ADDR_MASK
            if beat_address in errors:
                truncated = True
                word = 0
            else:
                word = memory.get(beat_address, 0)
            values += [word >> (PIXEL_W * index) & PIXEL_MASK
                       for index in range(BEAT_PIXELS)]
        pixels += values[:count]
    line = 2 * cfg.view_w
    stream = [StreamPixel(data, index == 0, index % line == line - 1)
              for index, data in enumerate(pixels)]
    return ReaderResult(stream, reader_bursts(cfg), truncated)


# Stream input

@dataclass
class StreamBeat:
    """One AXI4-Stream transfer into amv_stream_in."""

    data: int
    user: bool = False
    last: bool = False

    def encode(self):
        return (self.data & PIXEL_MASK | int(self.user) << STREAM_USER_BIT
                | int(self.last) << STREAM_LAST_BIT)


RESET = "reset"


@dataclass
class StreamFrame:
    """A frame as amv_stream_in emits it.

    ended is False for a frame cut off by a reset, whose pixels are only
    those sent before the reset.
    """

    width: int
    height: int
    pixels: list = field(default_factory=list)
    truncated: bool = False
    ended: bool = False


def stream_in(beats, sizes):
    """Frames that amv_stream_in makes of a list of transfers.

    sizes gives (W, H) for each start of frame in order, or one pair for all.
    The entry RESET in beats stands for a core reset between two transfers.
    """
    frames = []
    size_index = 0
    beats = list(beats)
    position = 0
    synced = False
    late = False

    def next_size():
        nonlocal size_index
        if isinstance(sizes, tuple):
            return sizes
        size_index += 1
        return sizes[size_index - 1]

    while position < len(beats):
        beat = beats[position]

        # Reset between frames forgets a pending late start
        if beat is RESET:
            synced = False
            late = False
            position += 1
            continue

        # Discard pixels between frames
        if not beat.user:
            late = late or synced
            position += 1
            continue

        width, height = next_size()
        frame = StreamFrame(width, height, truncated=late)
        frames.append(frame)
        late = False
        synced = True
        position = _frame_body(beats, position, frame)
    return frames


def _frame_body(beats, position, frame):
    """Lines of one frame from its start of frame on; returns the position
    after the last transfer that the frame took or dropped."""
    length = 2 * frame.width
    early = False
    for y in range(frame.height):
        x = 0
        while x < length:
            if early:
                frame.pixels.append(StreamPixel(0, False, x == length - 1))
                x += 1
                continue
            if position >= len(beats) or beats[position] is RESET:
                return position
            beat = beats[position]

            # A second start of frame ends this one with zero lines
            if beat.user and (x or y):
                frame.truncated = True
                early = True
                continue

            frame.pixels.append(StreamPixel(beat.data, x == 0 and y == 0,
                                            x == length - 1))
            position += 1
            if x == length - 1 and not beat.last:
                frame.truncated = True
                position = _drop_to_last(beats, position)
            elif x < length - 1 and beat.last:
                frame.truncated = True
                for pad in range(x + 1, length):
                    frame.pixels.append(StreamPixel(0, False,
                                                    pad == length - 1))
                x = length - 1
            x += 1
    frame.ended = True
    return position


def _drop_to_last(beats, position):
    """Skip transfers up to and including the next tlast; a start of frame
    or a reset stops the skip and is kept."""
    while position < len(beats):
        beat = beats[position]
        if beat is RESET or beat.user:
            return position
        position += 1
        if beat.last:
            return position
    return position


def stream_beats(left, right, lengths=None, user_lines=(0,)):
    """Transfers of one side-by-side frame, line y with lengths[y] pixels.

    Lines shorter than 2W are cut, longer ones continue with random-looking
    pixels. tuser is set on the first pixel of every line in user_lines.
    """
    lines = [row_l + row_r for row_l, row_r
             in zip(np.asarray(left).tolist(), np.asarray(right).tolist())]
    if lengths is None:
        lengths = [len(line) for line in lines]
    out = []
    for y, length in enumerate(lengths):
        line = lines[y % len(lines)]
        for x in range(length):
            data = line[x] if x < len(line) else (0x1555_0000 | x) & PIXEL_MASK
            out.append(StreamBeat(data, x == 0 and y in user_lines,
                                  x == length - 1))
    return out


# Unpacking

@dataclass
class UnpackRecord:
    pixel: int
    x: int
    y: int
    view: int
    sof: bool = False

    def encode(self):
        return ((self.pixel & ((1 << 30) - 1)) | self.x << UNPACK_X_LSB
                | self.y << UNPACK_Y_LSB | self.view << UNPACK_VIEW_BIT
                | int(self.sof) << UNPACK_SOF_BIT)

    @classmethod
    def decode(cls, word):
        return cls(pixel=_field(word, 0, 30),
                   x=_field(word, UNPACK_X_LSB, COORD_W),
                   y=_field(word, UNPACK_Y_LSB, COORD_W),
                   view=_field(word, UNPACK_VIEW_BIT, 1),
                   sof=bool(_field(word, UNPACK_SOF_BIT, 1)))


def unpack(stream, width):
    """Records of amv_unpack; counters restart at every start of frame."""
    out = []
    p = 0
    y = 0
    for pixel in stream:
        if pixel.sof:
            p = 0
            y = 0
        view = int(p >= width)
        out.append(UnpackRecord(pixel.data, p - view * width, y, view,
                                pixel.sof))
        p += 1
        if p == 2 * width:
            p = 0
            y += 1
    return out


# Scaler

def positions(count, step, size):
    """Sample positions of analysis pixels 0 .. count - 1, 12 fraction bits."""
    index = np.arange(count, dtype=np.int64)
    raw = (((2 * index + 1) * step) >> 1) - HALF_PIXEL
    return np.clip(raw, 0, (size - 1) << POSITION_FRAC)


def scale_view(rgb, cfg):
    """8-bit analysis RGB [AH, AW, 3] of a 10-bit view [H, W, 3]."""
    pixels = np.asarray(rgb, dtype=np.int64)
    height, width = pixels.shape[:2]
    out_w, out_h = cfg.size
    xs = positions(out_w, cfg.step_x, width)
    ys = positions(out_h, cfg.step_y, height)
    i = xs >> POSITION_FRAC
    f = (xs >> 4) & 255
    j = ys >> POSITION_FRAC
    g = (ys >> 4) & 255
    i1 = np.minimum(i + 1, width - 1)
    j1 = np.minimum(j + 1, height - 1)

    # Horizontal pass, 4 fraction bits
    fh = f[None, :, None]
    across = (pixels[:, i] * (WEIGHT_ONE - fh) + pixels[:, i1] * fh + 8) >> 4

    # Vertical pass and rounding to 8 bits
    gv = g[:, None, None]
    total = across[j] * (WEIGHT_ONE - gv) + across[j1] * gv
    return np.minimum((total + 8192) >> 14, OUT_MAX)


def luma(rgb8):
    """BT.601 luma of 8-bit RGB."""
    rgb8 = np.asarray(rgb8, dtype=np.int64)
    return (77 * rgb8[..., 0] + 150 * rgb8[..., 1] + 29 * rgb8[..., 2]
            + 128) >> 8


def apix_words(rgb8, luma8, view):
    """AMV_APIX words of one analysis view as an [AH, AW] array."""
    rgb8 = np.asarray(rgb8, dtype=np.int64)
    height, width = luma8.shape
    words = (rgb8[..., 2] | rgb8[..., 1] << 8 | rgb8[..., 0] << 16
             | np.asarray(luma8, dtype=np.int64) << APIX_LUMA_LSB)
    words = words | np.int64(view) << APIX_VIEW_BIT
    words[:, width - 1] |= np.int64(1) << APIX_EOL_BIT
    words[0, 0] |= np.int64(1) << APIX_SOF_BIT
    return words


def analysis_image(left, right, cfg):
    """Analysis RGB and luma of both views, as (rgb8, luma8) pairs."""
    out = []
    for view in (left, right):
        rgb8 = scale_view(view, cfg)
        out.append((rgb8, luma(rgb8)))
    return out


def analysis_stream(left, right, cfg):
    """AMV_APIX records in order: left line b, then right line b."""
    (left_rgb, left_luma), (right_rgb, right_luma) = analysis_image(
        left, right, cfg)
    left_words = apix_words(left_rgb, left_luma, 0)
    right_words = apix_words(right_rgb, right_luma, 1)
    out = []
    for b in range(left_words.shape[0]):
        out += left_words[b].tolist()
        out += right_words[b].tolist()
    return out


def thumb_steps(cfg):
    """Grid cells per analysis pixel and line, u4.16."""
    kx = (cfg.step_x * cfg.recip_x + 2048) >> 12
    ky = (cfg.step_y * cfg.recip_y + 2048) >> 12
    return kx, ky


def thumb_places(count, step, limit):
    """Analysis index that holds each vertex, at most one a pixel or line."""
    out = []
    for index in range(count):
        if len(out) < limit and UNIT_16 * len(out) < (index + 1) * step:
            out.append(index)
    return out


@dataclass
class ThumbRecord:
    column: int
    row: int
    luma: int

    def encode(self):
        return (self.luma | self.column << THUMB_C_LSB
                | self.row << THUMB_R_LSB)

    @classmethod
    def decode(cls, word):
        return cls(_field(word, THUMB_C_LSB, 8), _field(word, THUMB_R_LSB, 7),
                   _field(word, 0, 8))


def thumbnail(left_luma, cfg):
    """Thumbnail records of the left analysis luma in row-major order."""
    out_h, out_w = np.shape(left_luma)
    kx, ky = thumb_steps(cfg)
    lines = thumb_places(out_h, ky, cfg.grid_rows)
    pixels = thumb_places(out_w, kx, cfg.grid_cols)
    return [ThumbRecord(c, r, int(left_luma[b, a]))
            for r, b in enumerate(lines) for c, a in enumerate(pixels)]


# Stimulus

def random_views(seed, width, height):
    """Left and right 10-bit RGB views [H, W, 3] with edges and gradients.

    Full-scale values are frequent so that the output clamp at 255 is met.
    """
    rng = np.random.default_rng(seed)
    ys, xs = np.mgrid[0:height, 0:width]
    views = []
    for _ in range(2):
        base = (512 + 400 * np.sin(xs / (3 + 9 * rng.random()))
                * np.cos(ys / (3 + 7 * rng.random())))
        rgb = np.stack([base + rng.normal(0, 60, base.shape)
                        for _ in range(3)], axis=-1)
        for _ in range(max(4, width * height // 400)):
            x0 = int(rng.integers(0, width))
            y0 = int(rng.integers(0, height))
            w = int(rng.integers(1, 12))
            h = int(rng.integers(1, 12))
            rgb[y0:y0 + h, x0:x0 + w] = rng.choice(
                [0, CHANNEL_MAX, float(rng.integers(0, CHANNEL_MAX + 1))],
                size=3)
        views.append(np.clip(np.rint(rgb), 0, CHANNEL_MAX).astype(np.int64))
    return views


def _write_meta(path, values):
    Path(path).write_text(" ".join(str(int(value)) for value in values)
                          + "\n")


def _frame_row(cfg, first, counts):
    regs = cfg.registers()
    return [regs["IN_SIZE"], regs["IN_FORMAT"], regs["ANA_STEP"],
            regs["GRID_SIZE"], regs["GRID_RECIP"]] + first + counts


def write_scaler_files(folder, seed, configs=None):
    """Unpack and scaler vectors for one frame per configuration.

    The files hold the frames one after the other. frames.txt has a line per
    frame with IN_SIZE, IN_FORMAT, ANA_STEP, GRID_SIZE, GRID_RECIP, the index
    of its first word in frame.hex, apix.hex and thumbs.hex, and its counts
    in those files, all in decimal.
    """
    configs = configs or [InputConfig()]
    folder = Path(folder)
    stream_words = []
    unpacked = []
    apix = []
    thumbs = []
    rows = []
    for number, cfg in enumerate(configs):
        left, right = random_views(seed + number, cfg.view_w, cfg.view_h)
        stream = frame_stream(pixel_words(left), pixel_words(right))
        images = analysis_image(left, right, cfg)
        frame_apix = analysis_stream(left, right, cfg)
        frame_thumbs = [record.encode()
                        for record in thumbnail(images[0][1], cfg)]
        first = [len(stream_words), len(apix), len(thumbs)]
        counts = [len(stream), len(frame_apix), len(frame_thumbs)]
        rows.append(_frame_row(cfg, first, counts))
        stream_words += [pixel.encode() for pixel in stream]
        unpacked += [record.encode() for record in unpack(stream, cfg.view_w)]
        apix += frame_apix
        thumbs += frame_thumbs
        print(f"scaler frame {number}: view {cfg.view_w}x{cfg.view_h}, "
              f"analysis {cfg.size[0]}x{cfg.size[1]}, "
              f"{len(frame_thumbs)} thumbnail samples")

    hexfile.write_words(folder / "frame.hex", stream_words,
                        "eol sof pixel[31:0]", STREAM_W)
    hexfile.write_words(folder / "unpacked.hex", unpacked,
                        "sof view y[10:0] x[10:0] rgb[29:0]", UNPACK_W)
    hexfile.write_words(folder / "apix.hex", apix,
                        "view eol sof luma[7:0] rgb[23:0]", APIX_W)
    hexfile.write_words(folder / "thumbs.hex", thumbs,
                        "r[6:0] c[7:0] luma[7:0]", THUMB_W)
    Path(folder / "frames.txt").write_text(
        "".join(" ".join(str(int(v)) for v in row) + "\n" for row in rows))
    return rows


def stream_cases(seed, width=16, height=6):
    """Transfers covering every line and frame check, with the sizes.

    The entry RESET in the list stands for a core reset.
    """
    rng = np.random.default_rng(seed)

    def views():
        return (rng.integers(0, 1 << 30, (height, width)),
                rng.integers(0, 1 << 30, (height, width)))

    full = 2 * width
    beats = []

    # Discarded before the first start of frame
    beats += stream_beats(*views(), [3, 5], user_lines=())[:4]
    beats += stream_beats(*views())

    # Long and short lines inside a frame, and a short last line
    beats += stream_beats(*views(), [full, full + 3, full, full - 5, full,
                                     full])
    beats += stream_beats(*views(), [full] * (height - 1) + [full - 1])

    # Early start of frame after a short line, inside a line and while a
    # long line is being dropped
    beats += stream_beats(*views(), [full, full, 7])
    beats += stream_beats(*views(), [full, 11])
    beats[-1].last = False
    beats += stream_beats(*views(), [full + 4])
    beats[-1].last = False

    # Late start of frame, once after a clean and once after a long last line
    beats += stream_beats(*views(), [full] * height + [4, 2])
    beats += stream_beats(*views(), [full] * height + [full + 2])

    # Reset in mid-frame, then pixels without tuser and a clean frame
    beats += stream_beats(*views(), [full, full, 9])
    beats.append(RESET)
    beats += stream_beats(*views(), [5])[1:]
    beats += stream_beats(*views())
    return beats, (width, height)


def write_stream_in_files(folder, seed, width=16, height=6):
    """Transfers into amv_stream_in and the frames it must emit.

    beats.hex holds {tlast, tuser, tdata}, with the word 3ffffffff standing
    for a core reset. frames.txt has a line per frame: first pixel in
    stream.hex, pixel count, truncated and ended.
    """
    folder = Path(folder)
    beats, size = stream_cases(seed, width, height)
    frames = stream_in(beats, size)
    words = [(1 << STREAM_W) - 1 if beat is RESET else beat.encode()
             for beat in beats]
    stream = []
    rows = []
    for frame in frames:
        rows.append((len(stream), len(frame.pixels), int(frame.truncated),
                     int(frame.ended)))
        stream += [pixel.encode() for pixel in frame.pixels]
    hexfile.write_words(folder / "beats.hex", words,
                        "tlast tuser tdata[31:0], all ones for a reset",
                        STREAM_W)
    hexfile.write_words(folder / "stream.hex", stream, "eol sof pixel[31:0]",
                        STREAM_W)
    _write_meta(folder / "meta.txt", (width, height, len(beats), len(frames),
                                      len(stream)))
    Path(folder / "frames.txt").write_text(
        "".join(" ".join(str(v) for v in row) + "\n" for row in rows))
    print(f"stream input vectors: {len(beats)} transfers, {len(frames)} "
          f"frames, {sum(frame.truncated for frame in frames)} truncated")
    return frames


def write_reader_files(folder, seed, cfg=None, error_beats=()):
    """DRAM contents of one packed frame, the bursts and the frame stream.

    dram.hex holds {address[39:0], data[255:0]} per beat, bursts.hex
    {beats[7:0], address[39:0]} in issue order and stream.hex the frame
    stream. meta.txt: W, H, top/bottom, address bits 39:32 and 31:0, stride,
    bursts, beats, pixels and truncated, in decimal.
    """
    cfg = cfg or InputConfig()
    folder = Path(folder)
    left, right = random_views(seed, cfg.view_w, cfg.view_h)
    memory = frame_memory(pixel_words(left), pixel_words(right), cfg)
    result = read_frame(memory, cfg, error_beats)
    hexfile.write_words(folder / "dram.hex",
                        [address << 256 | word
                         for address, word in sorted(memory.items())],
                        "address[39:0] data[255:0]", 296)
    hexfile.write_words(folder / "bursts.hex",
                        [length << 40 | address
                         for address, length in result.bursts],
                        "beats[7:0] address[39:0]", 48)
    hexfile.write_words(folder / "stream.hex",
                        [pixel.encode() for pixel in result.stream],
                        "eol sof pixel[31:0]", STREAM_W)
    _write_meta(folder / "meta.txt",
                (cfg.view_w, cfg.view_h, int(cfg.top_bottom),
                 cfg.address >> 32, cfg.address & PIXEL_MASK, cfg.stride,
                 len(result.bursts), sum(n for _, n in result.bursts),
                 len(result.stream), int(result.truncated)))
    print(f"reader vectors: {cfg.view_w}x{cfg.view_h} "
          f"{'top/bottom' if cfg.top_bottom else 'side-by-side'}, "
          f"{len(result.bursts)} bursts, truncated {int(result.truncated)}")
    return result
