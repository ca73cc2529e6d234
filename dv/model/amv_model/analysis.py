"""Feature analysis, matching and binning"""

from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

from . import hexfile

# Analysis image sizes
FULL_SIZE = (512, 288)
SMALL_SIZE = (256, 144)
BORDER = 8
TILE = 16
CAP_MAX = 8
SCORE_MAX = 65535
TOLERANCE_MAX = 16

# Feature record
FEAT_W = 293
FEAT_X_LSB = 0
FEAT_Y_LSB = 9
FEAT_SCORE_LSB = 18
FEAT_DESC_LSB = 34
FEAT_VIEW_BIT = 290
FEAT_MARK_BIT = 291
FEAT_LAST_BIT = 292
DESC_W = 256

# Analysis pixel record
APIX_W = 35
APIX_LUMA_LSB = 24
APIX_SOF_BIT = 32
APIX_EOL_BIT = 33
APIX_VIEW_BIT = 34

# Match record and bins
COORD_W = 14
COORD_MAX = (1 << COORD_W) - 1
CONF_MAX = 255
MATCH_W = 64
MATCH_REC_W = 66
MATCH_MARK_BIT = 64
MATCH_LAST_BIT = 65
BIN_W = 256
BIN_ENTRIES = 4
BIN_WINDOW_ROWS = 16
BIN_BLOCK = 0xA_2000
BIN_WORD_BYTES = 32
ADDR_W = 40

# Walsh-Hadamard rows of order 4 in sequency order
WALSH = np.array([[1, 1, 1, 1],
                  [1, 1, -1, -1],
                  [1, -1, -1, 1],
                  [1, -1, 1, -1]], dtype=np.int64)


def _field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def _signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


@dataclass
class AnalysisConfig:
    """Register fields that the analysis path reads."""

    small: bool = True
    threshold: int = 40
    cap: int = 4
    match_threshold: int = 64
    tolerance: int = 3
    conf_shift: int = 0
    disp_min: int = -8
    disp_max: int = 32
    step_x: int = 5120
    step_y: int = 5120
    grid_cols: int = 32
    grid_rows: int = 18
    recip_x: int = 6553
    recip_y: int = 6553
    scratch: int = 0
    bin_set: int = 0

    @property
    def size(self):
        return SMALL_SIZE if self.small else FULL_SIZE

    @property
    def kept(self):
        return min(self.cap, CAP_MAX)

    @property
    def match_tolerance(self):
        return min(self.tolerance, TOLERANCE_MAX)

    def registers(self):
        """Register words by name."""
        return {
            "IN_FORMAT": int(self.small) << 2,
            "ANA_STEP": self.step_x | self.step_y << 16,
            "GRID_SIZE": self.grid_cols | self.grid_rows << 16,
            "GRID_RECIP": self.recip_x | self.recip_y << 16,
            "FEAT_CFG": self.threshold | self.cap << 16,
            "MATCH_CFG": (self.match_threshold | self.tolerance << 16
                          | self.conf_shift << 24),
            "MATCH_RANGE": (self.disp_min & 0x3FF
                            | (self.disp_max & 0x3FF) << 16),
        }

    @classmethod
    def from_registers(cls, words, scratch=0, bin_set=0):
        """Fields from register words by name; absent words read as zero."""
        def word(name):
            return words.get(name, 0)
        return cls(
            small=bool(word("IN_FORMAT") >> 2 & 1),
            threshold=_field(word("FEAT_CFG"), 0, 16),
            cap=_field(word("FEAT_CFG"), 16, 4),
            match_threshold=_field(word("MATCH_CFG"), 0, 9),
            tolerance=_field(word("MATCH_CFG"), 16, 5),
            conf_shift=_field(word("MATCH_CFG"), 24, 4),
            disp_min=_signed(word("MATCH_RANGE"), 10),
            disp_max=_signed(word("MATCH_RANGE") >> 16, 10),
            step_x=_field(word("ANA_STEP"), 0, 16),
            step_y=_field(word("ANA_STEP"), 16, 16),
            grid_cols=_field(word("GRID_SIZE"), 0, 8),
            grid_rows=_field(word("GRID_SIZE"), 16, 7),
            recip_x=_field(word("GRID_RECIP"), 0, 16),
            recip_y=_field(word("GRID_RECIP"), 16, 16),
            scratch=scratch, bin_set=bin_set)


# Corner score and suppression

def corner_scores(luma):
    """Corner score of every pixel, zero outside the interior."""
    image = np.asarray(luma, dtype=np.int64)
    height, width = image.shape
    gx = np.zeros_like(image)
    gy = np.zeros_like(image)
    gx[:, 1:-1] = image[:, 2:] - image[:, :-2]
    gy[1:-1, :] = image[2:, :] - image[:-2, :]

    def box3(values):
        padded = np.pad(values, 1)
        total = np.zeros_like(values)
        for dy in range(3):
            for dx in range(3):
                total += padded[dy:dy + height, dx:dx + width]
        return total

    a = box3(gx * gx) >> 4
    b = box3(gy * gy) >> 4
    c = box3(gx * gy) >> 4
    response = a * b - c * c - (((a + b) ** 2) >> 4)
    score = np.where(response > 0, np.minimum(response >> 10, SCORE_MAX), 0)

    interior = np.zeros_like(score, dtype=bool)
    interior[BORDER:height - BORDER, BORDER:width - BORDER] = True
    return np.where(interior, score, 0)


def candidates(scores, threshold):
    """Mask of pixels that pass the threshold and 3x3 suppression."""
    height, width = scores.shape
    padded = np.pad(scores, 1)
    keep = scores > threshold

    def neighbour(dx, dy):
        return padded[1 + dy:1 + dy + height, 1 + dx:1 + dx + width]

    # Earlier neighbours in scan order must be strictly lower
    for dx, dy in ((-1, -1), (0, -1), (1, -1), (-1, 0)):
        keep &= scores > neighbour(dx, dy)
    for dx, dy in ((1, 0), (-1, 1), (0, 1), (1, 1)):
        keep &= scores >= neighbour(dx, dy)
    return keep


def tile_features(scores, mask, cap):
    """Kept (x, y, score) per tile row, tiles left to right, rank order."""
    height, width = scores.shape
    kept = min(cap, CAP_MAX)
    ys, xs = np.nonzero(mask)
    tiles = {}
    for x, y in zip(xs.tolist(), ys.tolist()):
        tiles.setdefault((y // TILE, x // TILE), []).append(
            (int(scores[y, x]), x, y))
    rows = []
    for tile_row in range(height // TILE):
        row = []
        for tile_col in range(width // TILE):
            ranked = sorted(tiles.get((tile_row, tile_col), []),
                            key=lambda item: (-item[0], item[2], item[1]))
            row += [(x, y, score) for score, x, y in ranked[:kept]]
        rows.append(row)
    return rows


# Walsh-Hadamard descriptor

def descriptor(luma, x, y):
    """256-bit descriptor of the 16x16 patch around (x, y)."""
    image = np.asarray(luma, dtype=np.int64)
    patch = image[y - 8:y + 8, x - 8:x + 8]

    # Index cells as [cell row j, r, cell column i, c]
    cells = patch.reshape(4, 4, 4, 4)
    response = np.einsum("ur,vc,jric->jiuv", WALSH, WALSH, cells)
    bits = (response.reshape(-1) > 0).astype(np.uint8)
    return int.from_bytes(np.packbits(bits, bitorder="little").tobytes(),
                          "little")


# Feature stream

@dataclass
class Feature:
    x: int = 0
    y: int = 0
    score: int = 0
    descriptor: int = 0
    view: int = 0
    mark: bool = False
    last: bool = False

    def encode(self):
        return (self.x << FEAT_X_LSB
                | self.y << FEAT_Y_LSB
                | self.score << FEAT_SCORE_LSB
                | self.descriptor << FEAT_DESC_LSB
                | self.view << FEAT_VIEW_BIT
                | int(self.mark) << FEAT_MARK_BIT
                | int(self.last) << FEAT_LAST_BIT)

    @classmethod
    def decode(cls, word):
        return cls(x=_field(word, FEAT_X_LSB, 9),
                   y=_field(word, FEAT_Y_LSB, 9),
                   score=_field(word, FEAT_SCORE_LSB, 16),
                   descriptor=_field(word, FEAT_DESC_LSB, DESC_W),
                   view=_field(word, FEAT_VIEW_BIT, 1),
                   mark=bool(_field(word, FEAT_MARK_BIT, 1)),
                   last=bool(_field(word, FEAT_LAST_BIT, 1)))


def detect(luma, view, cfg):
    """Features of one view as a list per tile row."""
    scores = corner_scores(luma)
    rows = tile_features(scores, candidates(scores, cfg.threshold), cfg.cap)
    return [[Feature(x, y, score, descriptor(luma, x, y), view)
             for x, y, score in row] for row in rows]


def feature_stream(left_luma, right_luma, cfg):
    """Records of amv_features for one frame, markers included."""
    left = detect(left_luma, 0, cfg)
    right = detect(right_luma, 1, cfg)
    records = []
    last_row = len(left) - 1
    for tile_row, (left_row, right_row) in enumerate(zip(left, right)):
        records += left_row
        records.append(Feature(y=TILE * tile_row, view=0, mark=True))
        records += right_row
        records.append(Feature(y=TILE * tile_row, view=1, mark=True,
                               last=tile_row == last_row))
    return records


# Matching

def view_coord(value, step):
    """Analysis pixel or line to view position in u12.2."""
    return min(max((((2 * value + 1) * step) >> 11) - 2, 0), COORD_MAX)


@dataclass
class MatchResult:
    left: Feature
    right: Feature
    best: int
    second: int
    confidence: int


def match_features(records, cfg):
    """Accepted matches per tile row of the left view, in stream order."""
    rights = [record for record in records
              if record.view == 1 and not record.mark]
    return _match_rows(_rows_of(records), rights, cfg)


def _rows_of(records):
    """Left features grouped by tile row, as the left markers close them."""
    rows = []
    current = []
    for record in records:
        if record.view != 0:
            continue
        if record.mark:
            rows.append(current)
            current = []
        else:
            current.append(record)
    return rows


def _match_rows(left_rows, rights, cfg):
    tolerance = cfg.match_tolerance
    out = []
    for row in left_rows:
        matched = []
        for left in row:
            partners = [
                right for right in rights
                if abs(right.y - left.y) <= tolerance
                and cfg.disp_min <= left.x - right.x <= cfg.disp_max]
            if not partners:
                continue

            # Take the first of equal best distances
            distances = [(left.descriptor ^ right.descriptor).bit_count()
                         for right in partners]
            best = min(distances)
            index = distances.index(best)
            others = distances[:index] + distances[index + 1:]
            second = min(others) if others else DESC_W
            if best > cfg.match_threshold:
                continue
            confidence = min(CONF_MAX,
                             ((second - best) << cfg.conf_shift) + 1)
            matched.append(MatchResult(left, partners[index], best, second,
                                       confidence))
        out.append(matched)
    return out


@dataclass
class MatchRecord:
    source_x: int = 0
    source_y: int = 0
    target_x: int = 0
    target_y: int = 0
    confidence: int = 0
    mark: bool = False
    last: bool = False

    def entry(self):
        return (self.source_x
                | self.source_y << COORD_W
                | self.target_x << 2 * COORD_W
                | self.target_y << 3 * COORD_W
                | self.confidence << 4 * COORD_W)

    def encode(self):
        return (self.entry()
                | int(self.mark) << MATCH_MARK_BIT
                | int(self.last) << MATCH_LAST_BIT)

    @classmethod
    def decode(cls, word):
        return cls(source_x=_field(word, 0, COORD_W),
                   source_y=_field(word, COORD_W, COORD_W),
                   target_x=_field(word, 2 * COORD_W, COORD_W),
                   target_y=_field(word, 3 * COORD_W, COORD_W),
                   confidence=_field(word, 4 * COORD_W, 8),
                   mark=bool(_field(word, MATCH_MARK_BIT, 1)),
                   last=bool(_field(word, MATCH_LAST_BIT, 1)))


def match_streams(records, cfg):
    """Left and right binner streams of the matcher for one frame."""
    rows = match_features(records, cfg)
    tolerance = cfg.match_tolerance
    left_stream = []
    right_stream = []
    for tile_row, matched in enumerate(rows):
        for result in matched:
            lx = view_coord(result.left.x, cfg.step_x)
            ly = view_coord(result.left.y, cfg.step_y)
            rx = view_coord(result.right.x, cfg.step_x)
            ry = view_coord(result.right.y, cfg.step_y)
            left_stream.append(MatchRecord(lx, ly, rx, ry, result.confidence))
            right_stream.append(MatchRecord(rx, ry, lx, ly,
                                            result.confidence))
        bound = TILE * (tile_row + 1)
        last = tile_row == len(rows) - 1
        left_stream.append(MatchRecord(
            source_y=view_coord(bound, cfg.step_y), mark=True, last=last))
        right_stream.append(MatchRecord(
            source_y=view_coord(max(0, bound - tolerance), cfg.step_y),
            mark=True, last=last))
    return left_stream, right_stream


# Binning

def cell_of(x, y, cfg):
    """Cell (column, row) of a u12.2 source point."""
    column = min((x * cfg.recip_x) >> 18, cfg.grid_cols - 2)
    row = min((y * cfg.recip_y) >> 18, cfg.grid_rows - 2)
    return column, row


def bin_insert(entries, record):
    """Entries of a bin after a new match, in rank order."""
    if len(entries) == BIN_ENTRIES:
        if record.confidence <= entries[-1].confidence:
            return entries
        entries = entries[:-1]
    rank = len(entries)
    while rank and entries[rank - 1].confidence < record.confidence:
        rank -= 1
    return entries[:rank] + [record] + entries[rank:]


def bin_word(entries):
    word = 0
    for index, entry in enumerate(entries):
        word |= entry.entry() << (MATCH_W * index)
    return word


def bin_base(cfg, view):
    return cfg.scratch + BIN_BLOCK * (2 * cfg.bin_set + view)


@dataclass
class BinResult:
    words: list
    writes: list
    dropped: int
    matches: int
    drops: list = field(default_factory=list)


def bin_stream(stream, cfg, view):
    """Bin words per vertex and the writes of one binner, in issue order."""
    columns = cfg.grid_cols
    rows = cfg.grid_rows
    bins = {}
    words = [0] * (columns * rows)
    writes = []
    next_row = 0
    dropped = 0
    drops = []
    matches = 0
    base = bin_base(cfg, view)

    def write_rows(limit):
        nonlocal next_row
        while next_row < limit:
            for column in range(columns):
                vertex = column * rows + next_row
                word = bin_word(bins.pop(vertex, []))
                words[vertex] = word
                writes.append((base + BIN_WORD_BYTES * vertex, word))
            next_row += 1

    for record in stream:
        if record.mark:
            if record.last:
                write_rows(rows)
            else:
                bound = min((record.source_y * cfg.recip_y) >> 18, rows - 2)
                write_rows(bound)
            continue
        column, row = cell_of(record.source_x, record.source_y, cfg)
        if row < next_row:
            raise ValueError(f"match in written cell row {row}")
        if row - next_row >= BIN_WINDOW_ROWS:
            dropped += 1
            drops.append(record)
            continue
        matches += 1
        vertex = column * rows + row
        bins[vertex] = bin_insert(bins.get(vertex, []), record)
    return BinResult(words, writes, dropped, matches, drops)


def analyse_frame(left_luma, right_luma, cfg):
    """Feature records, both match streams and both binners' results."""
    features = feature_stream(left_luma, right_luma, cfg)
    left_stream, right_stream = match_streams(features, cfg)
    bins = (bin_stream(left_stream, cfg, 0), bin_stream(right_stream, cfg, 1))
    return features, (left_stream, right_stream), bins


# Stimulus

def textured_view(rng, width, height, blobs=60):
    """8-bit luma with smooth shading and bright and dark rectangles."""
    ys, xs = np.mgrid[0:height, 0:width]
    image = 96.0 + 40.0 * np.sin(xs / 23.0) * np.cos(ys / 17.0)
    for _ in range(blobs):
        x0 = int(rng.integers(0, width))
        y0 = int(rng.integers(0, height))
        w = int(rng.integers(3, 14))
        h = int(rng.integers(3, 14))
        image[y0:y0 + h, x0:x0 + w] += float(rng.choice([-1, 1])) \
            * float(rng.integers(40, 110))
    image += rng.normal(0.0, 1.5, image.shape)
    return np.clip(np.rint(image), 0, 255).astype(np.int64)


def shifted_view(image, disparity, vertical=0):
    """Right view whose pixel (x, y) is the left pixel (x + d, y - v)."""
    height, width = image.shape
    ys, xs = np.mgrid[0:height, 0:width]
    sx = np.clip(xs + disparity, 0, width - 1)
    sy = np.clip(ys - vertical, 0, height - 1)
    return image[sy, sx]


def stereo_pair(seed, cfg, disparity=6, vertical=1, blobs=None):
    """Left and right analysis luma with a known shift."""
    rng = np.random.default_rng(seed)
    width, height = cfg.size
    if blobs is None:
        blobs = width * height // 600
    left = textured_view(rng, width, height, blobs)
    right = shifted_view(left, disparity, vertical)
    right = np.clip(right + rng.integers(-1, 2, right.shape), 0, 255)
    return left, right


def pixel_stream(left_luma, right_luma):
    """AMV_APIX records, lines alternating left and right; grey RGB."""
    height, width = left_luma.shape
    records = []
    for y in range(height):
        for view, image in ((0, left_luma), (1, right_luma)):
            for x in range(width):
                luma = int(image[y, x])
                word = luma << 16 | luma << 8 | luma
                word |= luma << APIX_LUMA_LSB
                word |= int(y == 0 and x == 0) << APIX_SOF_BIT
                word |= int(x == width - 1) << APIX_EOL_BIT
                word |= view << APIX_VIEW_BIT
                records.append(word)
    return records


def random_match_stream(seed, cfg, count=400, band=8, marker_share=0.5):
    """Match stream with clustered sources, tied confidences and sparse
    markers, obeying the marker bound."""
    rng = np.random.default_rng(seed)
    height = int(((cfg.grid_rows - 1) << 18) // max(cfg.recip_y, 1)) + 4
    width = int(((cfg.grid_cols - 1) << 18) // max(cfg.recip_x, 1)) + 4
    band_units = 4 * band
    bands = -(-height // band_units)
    stream = []
    per_band = max(1, count // bands)
    for index in range(bands):
        for _ in range(int(rng.integers(0, 2 * per_band + 1))):
            if rng.random() < 0.3 and stream and not stream[-1].mark:
                anchor_record = stream[-1]
                sx = anchor_record.source_x
                low = max(anchor_record.source_y, index * band_units)
            else:
                sx = int(rng.integers(0, width))
                low = index * band_units
            sy = int(rng.integers(low, (index + 1) * band_units))
            stream.append(MatchRecord(
                min(sx, COORD_MAX), min(sy, COORD_MAX),
                int(rng.integers(0, COORD_MAX + 1)),
                int(rng.integers(0, COORD_MAX + 1)),
                int(rng.choice([1, 7, 7, 64, 128, 200, 255,
                                int(rng.integers(1, 256))]))))
        if index == bands - 1:
            stream.append(MatchRecord(
                source_y=min((index + 1) * band_units, COORD_MAX),
                mark=True, last=True))
        elif rng.random() < marker_share:
            stream.append(MatchRecord(
                source_y=min((index + 1) * band_units, COORD_MAX),
                mark=True))
    return stream


def _write_meta(path, values):
    Path(path).write_text(" ".join(str(int(value)) for value in values)
                          + "\n")


def write_feature_files(folder, seed, cfg=None, blank=False, **shift):
    """Stimulus and expected records of the features unit."""
    cfg = cfg or AnalysisConfig()
    folder = Path(folder)
    left, right = stereo_pair(seed, cfg, **shift)
    if blank:
        left = np.full_like(left, 128)
        right = np.full_like(right, 128)
    records = feature_stream(left, right, cfg)
    count = sum(1 for record in records if not record.mark)
    width, height = cfg.size
    regs = cfg.registers()

    hexfile.write_words(folder / "pixels.hex", pixel_stream(left, right),
                        "view eol sof luma[7:0] rgb[23:0]", APIX_W)
    hexfile.write_words(folder / "features.hex",
                        [record.encode() for record in records],
                        "last mark view descriptor[255:0] score y x", FEAT_W)
    _write_meta(folder / "meta.txt",
                (width, height, regs["IN_FORMAT"], regs["FEAT_CFG"], count,
                 len(records)))
    print(f"feature vectors: {width}x{height}, {count} features, "
          f"{len(records)} records")
    return records


def write_matcher_files(folder, seed, cfg=None, blank=False, **shift):
    """Feature records in and both match streams out."""
    cfg = cfg or AnalysisConfig()
    folder = Path(folder)
    left, right = stereo_pair(seed, cfg, **shift)
    if blank:
        left = np.full_like(left, 128)
        right = np.full_like(right, 128)
    records = feature_stream(left, right, cfg)
    left_stream, right_stream = match_streams(records, cfg)
    matches = sum(1 for record in left_stream if not record.mark)
    regs = cfg.registers()

    hexfile.write_words(folder / "features.hex",
                        [record.encode() for record in records],
                        "last mark view descriptor[255:0] score y x", FEAT_W)
    header = "last mark confidence target_y target_x source_y source_x"
    hexfile.write_words(folder / "left.hex",
                        [record.encode() for record in left_stream],
                        header, MATCH_REC_W)
    hexfile.write_words(folder / "right.hex",
                        [record.encode() for record in right_stream],
                        header, MATCH_REC_W)
    _write_meta(folder / "meta.txt",
                (regs["MATCH_CFG"], regs["MATCH_RANGE"], regs["ANA_STEP"],
                 len(records), matches, len(left_stream)))
    print(f"matcher vectors: {len(records)} feature records, "
          f"{matches} matches")
    return left_stream, right_stream


def write_binner_files(folder, seed, view=0, cfg=None, blank=False,
                       stream=None, **shift):
    """Match stream in, and the bin writes and words of one binner.

    The stream comes from a stereo pair unless one is given, for example
    from random_match_stream.
    """
    cfg = cfg or AnalysisConfig()
    folder = Path(folder)
    if stream is None:
        left, right = stereo_pair(seed, cfg, **shift)
        if blank:
            left = np.full_like(left, 128)
            right = np.full_like(right, 128)
        records = feature_stream(left, right, cfg)
        stream = match_streams(records, cfg)[view]
    result = bin_stream(stream, cfg, view)
    regs = cfg.registers()

    hexfile.write_words(folder / "matches.hex",
                        [record.encode() for record in stream],
                        "last mark confidence target_y target_x source_y "
                        "source_x", MATCH_REC_W)
    hexfile.write_words(folder / "addresses.hex",
                        [address for address, _ in result.writes],
                        "bin write address in issue order", ADDR_W)
    hexfile.write_words(folder / "writes.hex",
                        [word for _, word in result.writes],
                        "bin word in issue order", BIN_W)
    hexfile.write_words(folder / "bins.hex", result.words,
                        "bin word per vertex c h + r", BIN_W)
    _write_meta(folder / "meta.txt",
                (regs["GRID_SIZE"], regs["GRID_RECIP"], cfg.scratch >> 12,
                 cfg.bin_set, view, len(stream), len(result.writes),
                 result.matches, result.dropped))
    print(f"binner vectors: view {view}, {len(stream)} records, "
          f"{len(result.writes)} writes, {result.dropped} dropped")
    return result
