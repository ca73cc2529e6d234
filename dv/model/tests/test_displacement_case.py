"""Absolute against displacement unknowns"""

import numpy as np
import pytest

from amv_model import ldlt

ROWS = 18
COLUMNS = 32
LAMBDA_T = 0.02
LAMBDA_ANCHOR = 1e-3
LAMBDA_EDGE = 1000.0
LAMBDA_SAL = 1e-3
SPACING = 1000.0 / (COLUMNS - 1)


def x_problem(displacement):
    # Assemble the x problem of a frame without matches, edge-coupled down each column.
    n = ROWS * COLUMNS
    column, row = np.divmod(np.arange(n), ROWS)
    grid = column * SPACING
    previous = grid + 12.0 * np.sin(3.0 * np.pi * column / COLUMNS) + 6.0 * np.cos(2.0 * np.pi * row / ROWS)

    values = np.zeros((n, 6))
    values[:, 0] = LAMBDA_T + LAMBDA_ANCHOR
    for j in range(n):
        if row[j] < ROWS - 1:
            values[j, 1] = -LAMBDA_EDGE
            values[j, 0] += LAMBDA_EDGE
            values[j + 1, 0] += LAMBDA_EDGE
        if column[j] < COLUMNS - 1:
            values[j, 3] = -LAMBDA_SAL
            values[j, 0] += LAMBDA_SAL
            values[j + ROWS, 0] += LAMBDA_SAL

    # Saliency spacing toward dx cancels against the regular grid in displacement form.
    if displacement:
        values[:, 5] = LAMBDA_T * (previous - grid)
    else:
        values[:, 5] = LAMBDA_T * previous + LAMBDA_ANCHOR * grid
        for j in range(n):
            if column[j] < COLUMNS - 1:
                values[j, 5] -= LAMBDA_SAL * SPACING
                values[j + ROWS, 5] += LAMBDA_SAL * SPACING
    return ldlt.pack_grid(values, ROWS)


def solve_case(displacement):
    system = x_problem(displacement)
    x, _, failed = ldlt.solve(system)
    assert not failed
    result = ldlt.compare(x, ldlt.reference_solve(system), h=ROWS)
    print(("displacement" if displacement else "absolute") + " form: " + result.report(5))
    return result


def test_displacement_form_within_half_pixel():
    result = solve_case(displacement=True)
    assert result.share == 1.0
    assert result.max_error < 0.5


def test_absolute_form_error():
    # The absolute form is measured for the record; it misses by about 10 pixels.
    absolute = solve_case(displacement=False)
    displacement = solve_case(displacement=True)
    assert absolute.max_error > displacement.max_error
