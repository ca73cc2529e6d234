"""Warp interpolation and splat jobs"""

from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

from . import hexfile, render

UNITS = 4
MAX_VIEWS = 9
PROBLEMS = 4
ONE = 1 << 16
WARP_FRAC = 12
ROW_WORDS = 112
WINDOW_ROWS = 48
TOKEN_LAST = 4095
TOKEN_MAX = 4094

# Scratch layout of the warp slots
WARP_BASE = 0x270_0000
SLOT_BYTES = 0x5_4000
PROBLEM_BYTES = 0x1_5000
COLUMN_BYTES = 4 * ROW_WORDS
BEAT_BYTES = 32
BEAT_WORDS = 8
ADDR_W = 40
SPLAT_W = 140

# Shadow words of the register set
SHADOW_BASE = 0x100
SHADOW_WORDS = 31
REG_OFFSETS = {
    "IN_SIZE": 0x100, "IN_FORMAT": 0x104, "ANA_STEP": 0x108,
    "GRID_SIZE": 0x10C, "GRID_STEP": 0x110, "GRID_RECIP": 0x114,
    "VIEW_CFG": 0x13C, "PANEL_SIZE": 0x164, "PANEL_STEP": 0x168,
    "LATTICE": 0x16C, "SIGMA2_DISP": 0x170, "OUT_DELAY": 0x174,
}
for _view in range(MAX_VIEWS):
    REG_OFFSETS[f"VIEW_K{_view}"] = 0x140 + 4 * _view


def sat(value, bits):
    """Clamp to the signed range of the given width."""
    low = -(1 << (bits - 1))
    return min(max(value, low), -low - 1)


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


@dataclass
class WarpConfig:
    """Register fields that the warp interpolation reads."""

    width: int = 64
    height: int = 36
    grid_cols: int = 8
    grid_rows: int = 6
    recip_x: int = 6553
    recip_y: int = 8192
    views: int = 9
    baseline: int = 4096
    positions: list = field(default_factory=lambda: [
        round(4096 * i / 8) for i in range(MAX_VIEWS)])
    sources: list = field(default_factory=lambda: [
        int(i >= 4) for i in range(MAX_VIEWS)])
    step_x: int = 8192
    step_y: int = 4096
    margin: int = 0
    scratch: int = 0
    slot: int = 0

    def registers(self):
        """Register words by name."""
        words = {
            "IN_SIZE": self.width | self.height << 16,
            "GRID_SIZE": self.grid_cols | self.grid_rows << 16,
            "GRID_RECIP": self.recip_x | self.recip_y << 16,
            "VIEW_CFG": self.views | self.baseline << 16,
            "PANEL_STEP": self.step_x | self.step_y << 16,
            "OUT_DELAY": self.margin << 16,
        }
        for view in range(MAX_VIEWS):
            words[f"VIEW_K{view}"] = (self.positions[view] & 0xFFFF
                                      | self.sources[view] << 16)
        return words

    def register_set(self, extra=None):
        """The 31 shadow words as the stages receive them."""
        words = dict(self.registers())
        words.update(extra or {})
        out = [0] * SHADOW_WORDS
        for name, value in words.items():
            out[(REG_OFFSETS[name] - SHADOW_BASE) // 4] = value
        return out

    @classmethod
    def from_registers(cls, words, scratch=0, slot=0):
        def word(name):
            return words.get(name, 0)
        return cls(
            width=word("IN_SIZE") & 0x7FF,
            height=word("IN_SIZE") >> 16 & 0x7FF,
            grid_cols=word("GRID_SIZE") & 0xFF,
            grid_rows=word("GRID_SIZE") >> 16 & 0x7F,
            recip_x=word("GRID_RECIP") & 0xFFFF,
            recip_y=word("GRID_RECIP") >> 16 & 0xFFFF,
            views=word("VIEW_CFG") & 0xF,
            baseline=word("VIEW_CFG") >> 16 & 0xFFFF,
            positions=[signed(word(f"VIEW_K{v}"), 16)
                       for v in range(MAX_VIEWS)],
            sources=[word(f"VIEW_K{v}") >> 16 & 1 for v in range(MAX_VIEWS)],
            step_x=word("PANEL_STEP") & 0xFFFF,
            step_y=word("PANEL_STEP") >> 16 & 0xFFFF,
            margin=word("OUT_DELAY") >> 16 & 0x3F,
            scratch=scratch, slot=slot)

    def enabled(self):
        return [view for view in range(min(self.views, MAX_VIEWS))]

    def unit_views(self, unit, source):
        return [view for view in self.enabled()
                if view % UNITS == unit and self.sources[view] == source]


def view_factor(position, source, baseline):
    """k_v with 12 fraction bits."""
    if source == 0:
        return sat((position * baseline) >> 11, 16)
    return sat(((4096 - position) * baseline) >> 11, 16)


def frame_constants(cfg):
    """CXU, CXV, CYU, CYV with 16 fraction bits."""
    return ((cfg.recip_x * cfg.step_x) >> 12, (cfg.recip_y * cfg.step_x) >> 12,
            (cfg.recip_x * cfg.step_y) >> 12, (cfg.recip_y * cfg.step_y) >> 12)


# Warp fetch

def warp_region(cfg, problem):
    return (cfg.scratch + WARP_BASE + SLOT_BYTES * cfg.slot
            + PROBLEM_BYTES * problem)


def last_cell_row(cfg):
    return min(((cfg.height - 1) * cfg.recip_y) >> 16, cfg.grid_rows - 2)


def fetch_reads(cfg):
    """Read addresses of the warp fetch in issue order, with the cell row,
    problem, column and beat of each."""
    reads = []
    for row in range(last_cell_row(cfg) + 1):
        for problem in range(PROBLEMS):
            base = warp_region(cfg, problem)
            for column in range(cfg.grid_cols):
                address = base + COLUMN_BYTES * column + BEAT_BYTES * (row >> 3)
                reads.append((address, row, problem, column, 0))
                if row % 8 == 7:
                    reads.append((address + BEAT_BYTES, row, problem, column,
                                  1))
    return reads


def warp_memory(cfg, problems):
    """DRAM beats of a warp slot as {address: 256-bit word}.

    problems holds four arrays of 32-bit words indexed [column, row].
    """
    memory = {}
    for problem, words in enumerate(problems):
        words = np.asarray(words, dtype=np.int64) & 0xFFFF_FFFF
        base = warp_region(cfg, problem)
        for column in range(cfg.grid_cols):
            padded = [0] * ROW_WORDS
            padded[:cfg.grid_rows] = [int(w) for w in words[column]]
            for beat in range(ROW_WORDS // BEAT_WORDS):
                data = 0
                for index in range(BEAT_WORDS):
                    data |= padded[BEAT_WORDS * beat + index] << (32 * index)
                memory[base + COLUMN_BYTES * column + BEAT_BYTES * beat] = data
    return memory


def clamp_word(word):
    """Displacement word clamped to sat24 as it is read."""
    return sat(signed(word, 32), 24)


def warp_bands(cfg, memory=None, errors=(), valid=True):
    """Displacements of vertex rows r and r + 1 for every cell row r.

    Returns an array [cell row, problem, column, 2]. An index in errors is a
    read, in fetch order, whose beat came back with an error response.
    """
    rows = last_cell_row(cfg) + 1
    bands = np.zeros((rows, PROBLEMS, cfg.grid_cols, 2), dtype=np.int64)
    if not valid:
        return bands
    errors = set(errors)
    pending = {}
    for index, (address, row, problem, column, beat) in enumerate(
            fetch_reads(cfg)):
        data = 0 if index in errors else memory.get(address, 0)
        pending[(row, problem, column, beat)] = data
    for row in range(rows):
        for problem in range(PROBLEMS):
            for column in range(cfg.grid_cols):
                for step in range(2):
                    vertex_row = row + step
                    beat = int(vertex_row >> 3 != row >> 3)
                    data = pending[(row, problem, column, beat)]
                    word = data >> (32 * (vertex_row % BEAT_WORDS)) \
                        & 0xFFFF_FFFF
                    bands[row, problem, column, step] = clamp_word(word)
    return bands


# Interpolation

def cell(position, recip, vertices):
    """Cell and u1.16 fraction of a source pixel or row."""
    scaled = position * recip
    index = min(scaled >> 16, vertices - 2)
    return index, min(scaled - ONE * index, ONE)


def bilinear(band, column, fx, fy):
    """disp, dL and vv of one displacement axis from a band [column, 2]."""
    vertical = [int(band[i, 1] - band[i, 0]) for i in (column, column + 1)]
    along = [int(band[i, 0]) + ((fy * vertical[n]) >> 16)
             for n, i in enumerate((column, column + 1))]
    across = along[1] - along[0]
    disp = along[0] + ((fx * across) >> 16)
    down = vertical[0] + ((fx * (vertical[1] - vertical[0])) >> 16)
    return disp, across, down


@dataclass
class PixelTerms:
    """Panel displacement (12 fraction bits) and derivatives (16)."""

    dx: int
    dy: int
    gxu: int
    gxv: int
    gyu: int
    gyv: int


def pixel_terms(cfg, bands, source, u, y, constants=None):
    cxu, cxv, cyu, cyv = constants or frame_constants(cfg)
    column, fx = cell(u, cfg.recip_x, cfg.grid_cols)
    row, fy = cell(y, cfg.recip_y, cfg.grid_rows)
    band = bands[row]
    disp_x, across_x, down_x = bilinear(band[2 * source], column, fx, fy)
    disp_y, across_y, down_y = bilinear(band[2 * source + 1], column, fx, fy)
    return PixelTerms(
        dx=(disp_x * cfg.step_x) >> 12,
        dy=(disp_y * cfg.step_y) >> 12,
        gxu=sat((across_x * cxu) >> 12, 24),
        gxv=sat((down_x * cxv) >> 12, 24),
        gyu=sat((across_y * cyu) >> 12, 24),
        gyv=sat((down_y * cyv) >> 12, 24))


def splat_job(cfg, terms, factor, u, y, pixel, view, source):
    """AMV_SPLAT fields of one source pixel in one view."""
    big_u = u * cfg.step_x
    big_y = y * cfg.step_y
    return render.SplatJob(
        x=sat((4096 * big_u + factor * terms.dx + (1 << 17)) >> 18, 20),
        y=sat((4096 * big_y + factor * terms.dy + (1 << 17)) >> 18, 20),
        j00=sat((ONE * cfg.step_x + factor * terms.gxu + (1 << 15)) >> 16, 16),
        j01=sat((factor * terms.gxv + (1 << 15)) >> 16, 16),
        j10=sat((factor * terms.gyu + (1 << 15)) >> 16, 16),
        j11=sat((ONE * cfg.step_y + factor * terms.gyv + (1 << 15)) >> 16, 16),
        rgb=((pixel >> 20) & 0x3FF, (pixel >> 10) & 0x3FF, pixel & 0x3FF),
        view=view, source=source)


def token_row(cfg, y):
    """Nominal panel row of the row pair after y."""
    if y == cfg.height - 1:
        return TOKEN_LAST
    return min((cfg.step_y * (y + 1)) >> 12, TOKEN_MAX)


def token(cfg, y):
    return render.SplatJob(y=64 * token_row(cfg, y), eor=True)


def row_allowed(cfg, y, retire_row):
    """Memory-to-memory throttle: may row pair y start at this retire row."""
    return (min((cfg.step_y * y) >> 12, TOKEN_MAX) + cfg.margin
            < retire_row + WINDOW_ROWS)


def unit_jobs(cfg, bands, left, right):
    """Splat jobs of each render unit in order, tokens included.

    left and right are texture arrays [row, column] of 32-bit pixels.
    """
    constants = frame_constants(cfg)
    factors = [view_factor(cfg.positions[v], cfg.sources[v], cfg.baseline)
               for v in range(MAX_VIEWS)]
    plan = [[cfg.unit_views(unit, source) for source in (0, 1)]
            for unit in range(UNITS)]
    jobs = [[] for _ in range(UNITS)]
    for y in range(cfg.height):
        for source, texture in ((0, left), (1, right)):
            if not any(plan[unit][source] for unit in range(UNITS)):
                continue
            for u in range(cfg.width):
                terms = pixel_terms(cfg, bands, source, u, y, constants)
                pixel = int(texture[y][u]) & 0x3FFF_FFFF
                for unit in range(UNITS):
                    for view in plan[unit][source]:
                        jobs[unit].append(splat_job(
                            cfg, terms, factors[view], u, y, pixel, view,
                            source))
        for unit in range(UNITS):
            jobs[unit].append(token(cfg, y))
    return jobs


def interpolate(cfg, problems=None, left=None, right=None, errors=(),
                valid=True):
    """Splat jobs per unit from warp words [problem][column, row]."""
    memory = warp_memory(cfg, problems) if valid else {}
    bands = warp_bands(cfg, memory, errors, valid)
    return unit_jobs(cfg, bands, left, right)


# Float64 reference

def float_splats(cfg, displacement, left, right, cell_x=None, cell_y=None):
    """Float64 positions and Jacobians of every job, as render.Splats.

    displacement is [problem, column, row] in view pixels. Cells default to
    the size that the reciprocals encode. The jobs come view by view for each
    pixel in source order, tokens omitted.
    """
    cell_x = cell_x or ONE / cfg.recip_x
    cell_y = cell_y or ONE / cfg.recip_y
    sx = cfg.step_x / 4096.0
    sy = cfg.step_y / 4096.0
    grid = np.asarray(displacement, dtype=float)
    last_x = cfg.grid_cols - 2
    last_y = cfg.grid_rows - 2

    us, ys = np.meshgrid(np.arange(cfg.width, dtype=float),
                         np.arange(cfg.height, dtype=float))
    gx = us / cell_x
    gy = ys / cell_y
    cx = np.minimum(np.floor(gx).astype(int), last_x)
    cy = np.minimum(np.floor(gy).astype(int), last_y)
    fx = np.minimum(gx - cx, 1.0)
    fy = np.minimum(gy - cy, 1.0)

    def patch(values):
        v00 = values[cx, cy]
        v10 = values[cx + 1, cy]
        v01 = values[cx, cy + 1]
        v11 = values[cx + 1, cy + 1]
        value = ((1 - fx) * (1 - fy) * v00 + fx * (1 - fy) * v10
                 + (1 - fx) * fy * v01 + fx * fy * v11)
        d_du = ((1 - fy) * (v10 - v00) + fy * (v11 - v01)) / cell_x
        d_dv = ((1 - fx) * (v01 - v00) + fx * (v11 - v10)) / cell_y
        return value, d_du, d_dv

    parts = []
    for source, texture in ((0, left), (1, right)):
        views = [v for v in cfg.enabled() if cfg.sources[v] == source]
        if not views:
            continue
        wx, wx_u, wx_v = patch(grid[2 * source])
        wy, wy_u, wy_v = patch(grid[2 * source + 1])
        pixels = np.asarray(texture, dtype=np.int64) & 0x3FFF_FFFF
        rgb = np.stack([(pixels >> 20) & 0x3FF, (pixels >> 10) & 0x3FF,
                        pixels & 0x3FF], axis=-1)
        for view in views:
            position = cfg.positions[view] / 4096.0
            k = 2.0 * cfg.baseline / 4096.0 * (
                position if source == 0 else 1.0 - position)
            jac = np.empty(us.shape + (2, 2))
            jac[..., 0, 0] = (1.0 + k * wx_u) * sx
            jac[..., 0, 1] = k * wx_v * sx
            jac[..., 1, 0] = k * wy_u * sy
            jac[..., 1, 1] = (1.0 + k * wy_v) * sy
            parts.append(render.Splats(
                x=((us + k * wx) * sx).ravel(),
                y=((ys + k * wy) * sy).ravel(),
                jacobian=jac.reshape(-1, 2, 2),
                rgb=rgb.reshape(-1, 3),
                view=np.full(us.size, view, dtype=np.int64)))
    if not parts:
        return render.Splats(np.zeros(0), np.zeros(0), np.zeros((0, 2, 2)),
                             np.zeros((0, 3), dtype=np.int64),
                             np.zeros(0, dtype=np.int64))
    return render.Splats(*(np.concatenate([getattr(p, name) for p in parts])
                           for name in ("x", "y", "jacobian", "rgb", "view")))


def jobs_by_view(jobs):
    """Fixed jobs of every unit regrouped as float_splats orders them."""
    flat = [job for unit in jobs for job in unit if not job.eor]
    flat.sort(key=lambda job: (job.source, job.view))
    return flat


# Stimulus and vector files

def smooth_warp(seed, cfg, amplitude=6.0, keystone=2.0):
    """Float displacements [problem, column, row] in view pixels."""
    rng = np.random.default_rng(seed)
    columns = np.arange(cfg.grid_cols)[:, None] / max(cfg.grid_cols - 1, 1)
    rows = np.arange(cfg.grid_rows)[None, :] / max(cfg.grid_rows - 1, 1)
    out = np.zeros((PROBLEMS, cfg.grid_cols, cfg.grid_rows))
    for problem in range(PROBLEMS):
        sign = 1.0 if problem < 2 else -1.0
        phase = rng.uniform(0, 2 * np.pi, 2)
        wave = (np.sin(3.0 * columns + phase[0])
                * np.cos(2.0 * rows + phase[1]))
        if problem % 2 == 0:
            out[problem] = sign * amplitude * (0.5 + 0.5 * wave)
        else:
            out[problem] = sign * keystone * (2 * columns - 1) * (2 * rows - 1)
        out[problem] += rng.normal(0.0, 0.2, out[problem].shape)
    return out


def warp_words(displacement):
    """32-bit words with 12 fraction bits from float displacements."""
    values = np.floor(np.asarray(displacement) * (1 << WARP_FRAC) + 0.5)
    return values.astype(np.int64) & 0xFFFF_FFFF


def random_texture(seed, cfg):
    rng = np.random.default_rng(seed)
    shape = (cfg.height, cfg.width)
    red, green, blue = (rng.integers(0, 1024, shape) for _ in range(3))
    return red << 20 | green << 10 | blue


def write_warp_files(folder, seed, cfg=None, valid=True, errors=(),
                     displacement=None):
    """Stimulus and expected files of amv_warp_interp for one frame."""
    cfg = cfg or WarpConfig()
    folder = Path(folder)
    if displacement is None:
        displacement = smooth_warp(seed, cfg)
    problems = warp_words(displacement)
    left = random_texture(seed + 1, cfg)
    right = random_texture(seed + 2, cfg)
    memory = warp_memory(cfg, problems)
    jobs = interpolate(cfg, problems, left, right, errors, valid)
    reads = fetch_reads(cfg) if valid else []
    error_set = set(errors)

    hexfile.write_words(folder / "set.hex", cfg.register_set(),
                        "shadow word 0 to 30")
    hexfile.write_words(
        folder / "dram.hex",
        [address << 256 | data for address, data in sorted(memory.items())],
        "address[39:0] data[255:0]", ADDR_W + 256)
    hexfile.write_words(folder / "reads.hex",
                        [address for address, *_ in reads],
                        "read address in issue order", ADDR_W)
    hexfile.write_words(folder / "read_errors.hex",
                        [int(index in error_set) for index in range(len(reads))],
                        "1 where the read returns SLVERR", 4)
    texture = []
    for y in range(cfg.height):
        texture += [int(p) for p in left[y]] + [int(p) for p in right[y]]
    hexfile.write_words(folder / "texture.hex", texture,
                        "pixel {2'b0, R, G, B}, left row then right row")
    for unit in range(UNITS):
        hexfile.write_words(folder / f"unit{unit}.hex",
                            [job.encode() for job in jobs[unit]],
                            "source eor view[3:0] rgb[29:0] j11 j10 j01 j00 "
                            "y x", SPLAT_W)
    (folder / "meta.txt").write_text(" ".join(str(value) for value in (
        cfg.width, cfg.height, cfg.grid_cols, cfg.grid_rows, int(valid),
        cfg.slot, cfg.scratch >> 12, len(reads), len(memory),
        *(len(unit) for unit in jobs))) + "\n")
    print(f"warp vectors: {cfg.width}x{cfg.height}, {cfg.views} views, "
          f"{len(reads)} reads, {[len(unit) for unit in jobs]} jobs per unit")
    return jobs
