"""EWA render model."""

from dataclasses import dataclass

import numpy as np

SIGMA_I = 0.39
CODE_MAX = 1023
SUBPIXELS = 3
FOOTPRINT_SIGMAS = 3.0


@dataclass
class Lattice:
    a: int
    b: int
    c: int
    n: int

    @classmethod
    def from_word(cls, word):
        return cls(word & 0xF, (word >> 4) & 0xF, (word >> 8) & 0xF,
                   (word >> 12) & 0xF)

    def view(self, column, row):
        """View of subpixel column k in panel row l."""
        return (self.a * np.asarray(column) + self.b * np.asarray(row)
                + self.c) % self.n


@dataclass
class Splats:
    """Splat jobs as parallel arrays, one entry per source pixel and view."""

    x: np.ndarray
    y: np.ndarray
    jacobian: np.ndarray
    rgb: np.ndarray
    view: np.ndarray

    def __len__(self):
        return len(self.x)

    def chunk(self, start, stop):
        return Splats(self.x[start:stop], self.y[start:stop],
                      self.jacobian[start:stop], self.rgb[start:stop],
                      self.view[start:stop])


def subpixel_x(column):
    """Panel x of subpixel column k; pixel x is centred at x, green on it."""
    return (np.asarray(column, dtype=float) - 1.0) / SUBPIXELS


def covariance(jacobian, sigma2_disp, sigma_i=SIGMA_I):
    """J Wi J^T with each diagonal raised to at least sigma^2_disp."""
    jacobian = np.asarray(jacobian, dtype=float)
    cov = sigma_i ** 2 * np.einsum("nij,nkj->nik", jacobian, jacobian)
    cov[:, 0, 0] = np.maximum(cov[:, 0, 0], sigma2_disp)
    cov[:, 1, 1] = np.maximum(cov[:, 1, 1], sigma2_disp)
    return cov


def splat_terms(splats, sigma2_disp, sigma_i=SIGMA_I):
    """Conic (a, b, c), normalisation and half extents of every splat."""
    cov = covariance(splats.jacobian, sigma2_disp, sigma_i)
    det = cov[:, 0, 0] * cov[:, 1, 1] - cov[:, 0, 1] * cov[:, 1, 0]
    conic_a = cov[:, 1, 1] / det
    conic_b = -cov[:, 0, 1] / det
    conic_c = cov[:, 0, 0] / det
    jac_det = np.abs(np.linalg.det(splats.jacobian))
    norm = jac_det / (2.0 * np.pi * np.sqrt(det))
    half_x = FOOTPRINT_SIGMAS * np.sqrt(cov[:, 0, 0])
    half_y = FOOTPRINT_SIGMAS * np.sqrt(cov[:, 1, 1])
    return conic_a, conic_b, conic_c, norm, half_x, half_y


def render_float(splats, panel_w, panel_h, lattice, sigma2_disp,
                 chunk=4096):
    """Float64 weight and value sums per subpixel, shape (rows, 3 x width)."""
    columns = SUBPIXELS * panel_w
    weight_sum = np.zeros(panel_h * columns)
    value_sum = np.zeros(panel_h * columns)

    for start in range(0, len(splats), chunk):
        part = splats.chunk(start, start + chunk)
        conic_a, conic_b, conic_c, norm, half_x, half_y = splat_terms(
            part, sigma2_disp)

        # candidate rows and subpixel columns around each centre
        reach_y = int(np.ceil(half_y.max())) + 1
        reach_k = int(np.ceil(SUBPIXELS * half_x.max())) + 2
        rows = (np.floor(part.y)[:, None]
                + np.arange(-reach_y, reach_y + 1)[None, :]).astype(np.int64)
        centre_k = np.floor(SUBPIXELS * part.x + 1.0).astype(np.int64)
        ks = centre_k[:, None] + np.arange(-reach_k, reach_k + 1)[None, :]
        row_grid = np.repeat(rows[:, :, None], ks.shape[1], axis=2)
        k_grid = np.repeat(ks[:, None, :], rows.shape[1], axis=1)

        # footprint, panel and view masks
        dx = subpixel_x(k_grid) - part.x[:, None, None]
        dy = row_grid - part.y[:, None, None]
        inside = ((np.abs(dx) <= half_x[:, None, None])
                  & (np.abs(dy) <= half_y[:, None, None])
                  & (row_grid >= 0) & (row_grid < panel_h)
                  & (k_grid >= 0) & (k_grid < columns))
        inside &= lattice.view(k_grid, row_grid) == part.view[:, None, None]

        # Gaussian weight and subpixel value
        q = (conic_a[:, None, None] * dx * dx
             + 2.0 * conic_b[:, None, None] * dx * dy
             + conic_c[:, None, None] * dy * dy)
        weight = norm[:, None, None] * np.exp(-0.5 * q)
        colour = np.mod(k_grid, SUBPIXELS)
        value = np.take_along_axis(
            part.rgb.astype(float)[:, None, :].repeat(rows.shape[1], axis=1),
            colour, axis=2)

        index = (row_grid * columns + k_grid)[inside]
        np.add.at(weight_sum, index, weight[inside])
        np.add.at(value_sum, index, (weight * value)[inside])

    return (weight_sum.reshape(panel_h, columns),
            value_sum.reshape(panel_h, columns))


def normalize_float(weight_sum, value_sum, zero_code=0):
    """Codes from float sums, rounded to nearest; zero_code where no weight."""
    codes = np.full(weight_sum.shape, float(zero_code))
    live = weight_sum > 0.0
    codes[live] = value_sum[live] / weight_sum[live]
    return np.clip(np.rint(codes), 0, CODE_MAX).astype(np.int64)


def compare_frames(rendered, reference, tolerance=2, limit=50):
    """Share of subpixels within tolerance codes, and the misses."""
    rendered = np.asarray(rendered, dtype=np.int64)
    reference = np.asarray(reference, dtype=np.int64)
    if rendered.shape != reference.shape:
        raise ValueError("frame shapes differ")
    error = np.abs(rendered - reference)
    miss = np.argwhere(error > tolerance)
    share = 1.0 - len(miss) / error.size
    misses = [(int(row), int(k), int(rendered[row, k]),
               int(reference[row, k])) for row, k in miss[:limit]]
    return CompareResult(share, len(miss), misses)


@dataclass
class CompareResult:
    share: float
    miss_count: int
    misses: list

    def report(self):
        lines = [f"{self.share * 100:.3f}% of subpixels within tolerance, "
                 f"{self.miss_count} misses"]
        lines += [f"  row {row} subpixel {k}: rendered {got}, model {want}"
                  for row, k, got, want in self.misses]
        return "\n".join(lines)


def view_factor(position, source, baseline):
    """k_v of a view at a baseline position, from its source camera."""
    if source == 0:
        return 2.0 * position * baseline
    return 2.0 * (1.0 - position) * baseline


def pixel_warp(displacement_x, displacement_y, grid_h, step_x, step_y,
               view_w, view_h, factor, panel_step_x, panel_step_y):
    """Panel positions and Jacobians of every source pixel for one view.

    The grid warp holds displacements of vertex c h + r, which sits at
    (c step_x, r step_y) in the view. Positions are bilinear in each cell and
    the Jacobian is that of the bilinear patch.
    """
    grid_w = len(displacement_x) // grid_h
    dxg = np.asarray(displacement_x, dtype=float).reshape(grid_w, grid_h).T
    dyg = np.asarray(displacement_y, dtype=float).reshape(grid_w, grid_h).T

    # cell and fraction of every pixel
    px, py = np.meshgrid(np.arange(view_w, dtype=float),
                         np.arange(view_h, dtype=float))
    gx = px / step_x
    gy = py / step_y
    cx = np.clip(np.floor(gx).astype(int), 0, grid_w - 2)
    cy = np.clip(np.floor(gy).astype(int), 0, grid_h - 2)
    fx = gx - cx
    fy = gy - cy

    def patch(grid):
        g00 = grid[cy, cx]
        g01 = grid[cy + 1, cx]
        g10 = grid[cy, cx + 1]
        g11 = grid[cy + 1, cx + 1]
        value = (g00 * (1 - fx) * (1 - fy) + g10 * fx * (1 - fy)
                 + g01 * (1 - fx) * fy + g11 * fx * fy)
        d_dx = ((g10 - g00) * (1 - fy) + (g11 - g01) * fy) / step_x
        d_dy = ((g01 - g00) * (1 - fx) + (g11 - g10) * fx) / step_y
        return value, d_dx, d_dy

    ux, ux_dx, ux_dy = patch(dxg)
    uy, uy_dx, uy_dy = patch(dyg)

    # view interpolation and panel scale
    x = (px + factor * ux) * panel_step_x
    y = (py + factor * uy) * panel_step_y
    jacobian = np.empty(px.shape + (2, 2))
    jacobian[..., 0, 0] = (1.0 + factor * ux_dx) * panel_step_x
    jacobian[..., 0, 1] = factor * ux_dy * panel_step_x
    jacobian[..., 1, 0] = factor * uy_dx * panel_step_y
    jacobian[..., 1, 1] = (1.0 + factor * uy_dy) * panel_step_y
    return x, y, jacobian
