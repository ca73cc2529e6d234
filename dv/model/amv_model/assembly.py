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
    """One view's share of a frame, with arrays indexed by vertex c h + r."""

    grid_w: int
    grid_h: int
    step_x: float
    step_y: float
    bins: list
    saliency: np.ndarray
    edge: np.ndarray
    previous: np.ndarray = None
    scene_cut: bool = False

    @property
    def vertices(self):
        return self.grid_w * self.grid_h

    def match_count(self):
        return sum(len(decode_bin(word)) for word in self.bins)


def cell_weights(match, column, row, step_x, step_y):
    """Bilinear weights of a match on the vertices k, k+1, k+h, k+h+1."""
    fx = match.source_x / step_x - column
    fy = match.source_y / step_y - row
    return np.array([(1 - fx) * (1 - fy), (1 - fx) * fy,
                     fx * (1 - fy), fx * fy])


def point_scale(vertices, match_count):
    """c_pt, the share of vertices per match, 0 when there are no matches."""
    return vertices / match_count if match_count else 0.0


def assemble(frame, weights, problem, match_count=None):
    """Float64 normal equations of one problem, shape (vertices, 6)."""
    w = frame.grid_w
    h = frame.grid_h
    n = w * h
    axis = problem_axis(problem)
    if match_count is None:
        match_count = frame.match_count()
    out = np.zeros((n, len(COLUMNS)))
    saliency = np.asarray(frame.saliency, dtype=float)
    edge = np.asarray(frame.edge, dtype=float)

    # corner pairs of a cell: (first corner, second corner, column, vertex
    # offset of the column's owner from the cell's upper-left vertex)
    corners = (0, 1, h, h + 1)
    cell_pairs = ((0, 1, OFF_1, 0), (0, 2, OFF_H, 0), (0, 3, OFF_H1, 0),
                  (1, 2, OFF_HM1, 1), (1, 3, OFF_H, 1), (2, 3, OFF_1, h))

    def couple(low, high, column, weight):
        # a weight x (d_high - d_low)^2 term
        out[low, DIAG] += weight
        out[high, DIAG] += weight
        out[low, column] -= weight

    # anchor toward the regular grid
    out[:, DIAG] += weights.anchor

    # temporal term toward the previous displacement
    if not frame.scene_cut and weights.temporal != 0.0:
        out[:, DIAG] += weights.temporal
        if frame.previous is not None:
            out[:, RHS] += weights.temporal * np.asarray(frame.previous)

    # smoothness along columns and across them
    for k in range(n):
        row = k % h
        column = k // h
        down = row + 1 < h
        across = column + 1 < w
        sal = weights.saliency * saliency[k] ** 2
        edge_weight = weights.edge * edge[k] ** 2
        if down:
            couple(k, k + 1, OFF_1, sal)
            if axis == 0:
                couple(k, k + 1, OFF_1, edge_weight)
        if across:
            couple(k, k + h, OFF_H, sal)
            if axis == 1:
                couple(k, k + h, OFF_H, edge_weight)

    # data term, each match spread bilinearly over its cell
    point = weights.point * point_scale(n, match_count)
    for k, word in enumerate(frame.bins):
        matches = decode_bin(word)
        if not matches:
            continue
        row = k % h
        column = k // h
        if row + 1 >= h or column + 1 >= w:
            raise ValueError(f"matches in bin {k}, which has no cell")
        for match in matches:
            coefficients = cell_weights(match, column, row,
                                        frame.step_x, frame.step_y)
            scale = sample_saliency(saliency, k, h, coefficients)
            scale *= match.confidence / 256.0
            source = (match.source_x, match.source_y)[axis]
            target = (match.target_x, match.target_y)[axis]
            goal = 0.5 * (target - source)
            row_a = scale * coefficients
            for i, offset in enumerate(corners):
                out[k + offset, DIAG] += point * row_a[i] ** 2
                out[k + offset, RHS] += point * row_a[i] * scale * goal
            for i, j, column_index, owner in cell_pairs:
                out[k + owner, column_index] += point * row_a[i] * row_a[j]
    return out


def sample_saliency(saliency, k, h, coefficients):
    """Saliency at a match, interpolated from its cell's corners."""
    corners = saliency[[k, k + 1, k + h, k + h + 1]]
    return float(np.dot(corners, coefficients))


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
