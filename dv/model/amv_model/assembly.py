"""Float64 constraint assembly."""

from dataclasses import dataclass

import numpy as np
from scipy.linalg import solveh_banded

from . import fpformat

# Column order of an assembled vertex, as on the assembly-to-engine stream
COLUMNS = ("diag", "off_1", "off_hm1", "off_h", "off_h1", "rhs")
DIAG, OFF_1, OFF_HM1, OFF_H, OFF_H1, RHS = range(len(COLUMNS))

# Problems in frame order
PROBLEM_NAMES = ("lx", "ly", "rx", "ry")

# Bin entry fields, u12.2 view coordinates and an 8-bit confidence
COORD_W = 14
COORD_FRAC = 2
CONF_W = 8
ENTRY_W = 64
ENTRIES = 4
WARP_FRAC = 12
MAP_FRAC = 16
RECIP_FRAC = 16
FRACTION_BITS = 16

# Smallest solver word magnitude, and the relative bound of assembly arithmetic
SMALLEST = 2.0 ** -24
RELATIVE_BOUND = 2.0 ** -19


@dataclass
class Match:
    source_x: float
    source_y: float
    target_x: float
    target_y: float
    confidence: int


@dataclass
class Weights:
    temporal: float
    point: float
    saliency: float
    edge: float
    anchor: float

    @classmethod
    def from_words(cls, temporal, point, saliency, edge, anchor):
        """Weights from their register words in the solver format."""
        return cls(*(fpformat.to_float(word)
                     for word in (temporal, point, saliency, edge, anchor)))

    @classmethod
    def from_registers(cls, regs):
        return cls.from_words(regs.lambda_t, regs.lambda_pt, regs.lambda_sal,
                              regs.lambda_edge, regs.anchor)

    @classmethod
    def recommended(cls, anchor=1.0 / 1024):
        """The reference paper's relative weights (Section V-A3)."""
        return cls(temporal=1.0 / 50, point=1.0, saliency=10.0, edge=1000.0,
                   anchor=anchor)


def problem_view(problem):
    return problem >> 1


def problem_axis(problem):
    return problem & 1


def decode_bin(word):
    """Matches of one 256-bit bin word, empty entries skipped."""
    mask = (1 << COORD_W) - 1
    scale = 1.0 / (1 << COORD_FRAC)
    matches = []
    for index in range(ENTRIES):
        entry = (word >> (ENTRY_W * index)) & ((1 << ENTRY_W) - 1)
        confidence = (entry >> (4 * COORD_W)) & ((1 << CONF_W) - 1)
        if confidence == 0:
            continue
        coords = [((entry >> (COORD_W * field)) & mask) * scale
                  for field in range(4)]
        matches.append(Match(*coords, confidence))
    return matches


def encode_bin(matches):
    """Pack up to four (sx, sy, tx, ty, confidence) tuples in raw u12.2 units."""
    if len(matches) > ENTRIES:
        raise ValueError("a bin holds at most four matches")
    mask = (1 << COORD_W) - 1
    word = 0
    for index, (sx, sy, tx, ty, confidence) in enumerate(matches):
        entry = confidence << (4 * COORD_W)
        for field, value in enumerate((sx, sy, tx, ty)):
            if not 0 <= value <= mask:
                raise ValueError("coordinate outside u12.2")
            entry |= value << (COORD_W * field)
        word |= entry << (ENTRY_W * index)
    return word


def warp_to_float(words):
    """Displacements in view pixels from 32-bit warp words."""
    values = np.asarray(words, dtype=np.int64) & 0xFFFF_FFFF
    values = np.where(values >= 1 << 31, values - (1 << 32), values)
    return values / float(1 << WARP_FRAC)


@dataclass
class AssemblyInput:
    """One view's share of a frame, with arrays indexed by vertex c h + r.

    Samples are raw 16-bit fractions, the grid reciprocal is the GRID_RECIP
    word and the previous warp is given as warp words (None when absent).
    """

    grid_w: int
    grid_h: int
    grid_recip: int
    bins: list
    saliency: np.ndarray
    edge: np.ndarray
    previous_words: np.ndarray = None
    scene_cut: bool = False

    @property
    def vertices(self):
        return self.grid_w * self.grid_h

    @property
    def recip_x(self):
        return (self.grid_recip & 0xFFFF) / float(1 << RECIP_FRAC)

    @property
    def recip_y(self):
        return ((self.grid_recip >> 16) & 0xFFFF) / float(1 << RECIP_FRAC)

    def previous(self):
        if self.previous_words is None:
            return np.zeros(self.vertices)
        return warp_to_float(self.previous_words)

    def cells(self):
        """(vertex, match) of every match in a cell, in vertex order."""
        out = []
        for k, word in enumerate(self.bins):
            column, row = divmod(k, self.grid_h)
            if row + 1 >= self.grid_h or column + 1 >= self.grid_w:
                continue
            out += [(k, match) for match in decode_bin(word)]
        return out

    def match_count(self):
        return len(self.cells())


def grid_recip_word(step_x, step_y):
    """GRID_RECIP for a cell size in view pixels, truncated to u0.16."""
    return (int((1 << RECIP_FRAC) / step_y) << 16
            | int((1 << RECIP_FRAC) / step_x))


def cell_fractions(match, column, row, frame, exact=False):
    """Fractions of a match within its cell, 16-bit as the feeder forms them."""
    fx = match.source_x * frame.recip_x - column
    fy = match.source_y * frame.recip_y - row
    fx = min(max(fx, 0.0), 1.0)
    fy = min(max(fy, 0.0), 1.0)
    if not exact:
        fx = np.floor(fx * (1 << FRACTION_BITS)) / (1 << FRACTION_BITS)
        fy = np.floor(fy * (1 << FRACTION_BITS)) / (1 << FRACTION_BITS)
    return fx, fy


def point_scale(vertices, match_count):
    """c_pt, vertices per match, 0 when there are no matches."""
    return vertices / match_count if match_count else 0.0


def assemble(frame, weights, problem, npts=None, exact_fractions=False,
             with_bound=False):
    """Float64 normal equations of one problem, shape (vertices, 6).

    With with_bound, also returns for each element the largest difference
    that truncation in the solver format can explain (see error_bound).
    """
    w = frame.grid_w
    h = frame.grid_h
    n = w * h
    axis = problem_axis(problem)
    if npts is None:
        npts = frame.match_count()
    out = np.zeros((n, len(COLUMNS)))
    magnitude = np.zeros((n, len(COLUMNS)))
    floor = np.zeros((n, len(COLUMNS)))
    saliency = np.asarray(frame.saliency, dtype=float) / (1 << MAP_FRAC)
    edge = np.asarray(frame.edge, dtype=float) / (1 << MAP_FRAC)

    def add(index, column, value, flush=0.0):
        out[index, column] += value
        magnitude[index, column] += np.abs(value)
        floor[index, column] += flush

    # corner pairs of a cell: first corner, second corner, column, and the
    # offset of the column's owner from the cell's upper-left vertex
    corners = (0, 1, h, h + 1)
    cell_pairs = ((0, 1, OFF_1, 0), (0, 2, OFF_H, 0), (0, 3, OFF_H1, 0),
                  (1, 2, OFF_HM1, 1), (1, 3, OFF_H, 1), (2, 3, OFF_1, h))

    def couple(low, high, column, weight, factor):
        # factor x sample^2 x (d_high - d_low)^2, where a squared sample
        # below the smallest word is fed as zero
        flush = factor * SMALLEST
        add(low, DIAG, weight, flush)
        add(high, DIAG, weight, flush)
        add(low, column, -weight, flush)

    # anchor and temporal terms
    every = np.arange(n)
    add(every, DIAG, np.full(n, weights.anchor))
    if not frame.scene_cut:
        add(every, DIAG, np.full(n, weights.temporal))
        add(every, RHS, weights.temporal * frame.previous())

    # smoothness along columns and across them
    for k in range(n):
        column, row = divmod(k, h)
        sal = weights.saliency * saliency[k] ** 2
        edge_weight = weights.edge * edge[k] ** 2
        if row + 1 < h:
            couple(k, k + 1, OFF_1, sal, weights.saliency)
            if axis == 0:
                couple(k, k + 1, OFF_1, edge_weight, weights.edge)
        if column + 1 < w:
            couple(k, k + h, OFF_H, sal, weights.saliency)
            if axis == 1:
                couple(k, k + h, OFF_H, edge_weight, weights.edge)

    # data term, each match spread bilinearly over its cell
    point = weights.point * point_scale(n, npts)
    for k, match in frame.cells():
        column, row = divmod(k, h)
        fx, fy = cell_fractions(match, column, row, frame, exact_fractions)
        beta = np.array([(1 - fx) * (1 - fy), (1 - fx) * fy,
                         fx * (1 - fy), fx * fy])
        scale = saliency[k] * match.confidence / (1 << CONF_W)
        source = (match.source_x, match.source_y)[axis]
        target = (match.target_x, match.target_y)[axis]
        goal = 0.5 * (target - source)
        row_a = scale * beta
        target_term = scale * goal
        for i, offset in enumerate(corners):
            add(k + offset, DIAG, point * row_a[i] ** 2,
                point * SMALLEST * 2 * abs(row_a[i]))
            add(k + offset, RHS, point * row_a[i] * target_term,
                point * SMALLEST * (abs(row_a[i]) + abs(target_term)))
        for i, j, column_index, owner in cell_pairs:
            add(k + owner, column_index, point * row_a[i] * row_a[j],
                point * SMALLEST * (abs(row_a[i]) + abs(row_a[j])))

    if with_bound:
        return out, error_bound(magnitude, floor)
    return out


def error_bound(magnitude, floor):
    """Truncation bound of assembled elements.

    Each element passes through at most a few truncating steps (packing a
    feeder word, a multiply, packing a partial sum), each losing less than
    2^-23 of the magnitude it handles, so 2^-19 of the summed magnitudes
    covers them. A feeder word below 2^-24 is packed as zero, which floor
    accounts for, and so is a packed sum, up to four times per element.
    """
    return RELATIVE_BOUND * magnitude + floor + 4 * SMALLEST


def to_banded(assembled, h):
    """Lower band storage for solveh_banded, h + 1 subdiagonals."""
    n = assembled.shape[0]
    band = np.zeros((h + 2, n))
    band[0] = assembled[:, DIAG]
    band[1] = assembled[:, OFF_1]

    # with h = 2 the cell diagonal (h - 1) shares offset 1 with the column
    # pairs, on other vertices, so the two add
    band[h - 1] += assembled[:, OFF_HM1]
    band[h] = assembled[:, OFF_H]
    band[h + 1] = assembled[:, OFF_H1]
    return band


def solve(assembled, h):
    """Float64 displacements of an assembled problem."""
    return solveh_banded(to_banded(assembled, h), assembled[:, RHS],
                         lower=True)
