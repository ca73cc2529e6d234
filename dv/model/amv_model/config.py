"""Configuration check"""

from math import gcd

from . import inline, regs, render

VIEW_MAX = (1920, 1080)
VIEW_MIN = (64, 32)
GRID_COLS = (2, 192)
GRID_ROWS = (2, 108)
LATTICE_N_MAX = 9
PANEL_MAX = (3840, 2160)
VIEWS_MAX = 9

# Largest covariance diagonals, u4.12, whose box the rule gives without its clip at 23 columns
# and 7 rows
BOX_COVARIANCE_X = 27926
BOX_COVARIANCE_Y = 25600
CODE_PANEL_STEP = 9


def field(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


def lattice_of(words):
    return render.Lattice.from_word(words["LATTICE"])


def antialias_limit(words):
    """Largest SIGMA2_DISP that the inline build accepts with the set's lattice."""
    lattice = lattice_of(words)
    return render.antialias_limit(lattice.n, render.lattice_step(lattice))


def step_covariance(step):
    """Covariance term C00 or C11 of an unwarped splat job at a panel step, u4.12."""
    return (render.SIGMA2_I_Q12 * step * step) >> 24


def panel_step_error(step_x, step_y):
    """Code 9 when the box cannot hold an unwarped splat at the panel step, 0 otherwise."""
    if step_covariance(step_x) > BOX_COVARIANCE_X or step_covariance(step_y) > BOX_COVARIANCE_Y:
        return CODE_PANEL_STEP
    return 0


def panel_step_x_limit():
    """Largest horizontal panel step, u4.12, that the check accepts."""
    return max(step for step in range(1 << 16) if step_covariance(step) <= BOX_COVARIANCE_X)


def panel_step_y_limit():
    """Largest vertical panel step, u4.12, that the check accepts."""
    return max(step for step in range(1 << 16) if step_covariance(step) <= BOX_COVARIANCE_Y)


def token_error(delay, margin, step_y):
    """Inline build: a granted row would wait for a token row at full rate.

    g is the largest power of two that divides the vertical step, and a whole row when the step
    is a whole number of rows.
    """
    granule = min(step_y & -step_y, inline.STEP_ONE) if step_y else inline.STEP_ONE
    return inline.STEP_ONE * (margin + 1) - granule > (delay - 2) * step_y


def throttle_error(delay, margin, step_y):
    """Inline build: the throttle holds a source row longer than the retire of the rows between
    it and the first row that needs it."""
    holds = (delay - 1) * step_y >= (inline.WINDOW_ROWS - margin) * inline.STEP_ONE
    return holds and step_y > (inline.WINDOW_ROWS - 1 - 2 * margin) * inline.STEP_ONE


def wait_error(delay, margin, step_y):
    """Inline build: a delay and margin for which a render at full rate makes a granted row wait."""
    return token_error(delay, margin, step_y) or throttle_error(delay, margin, step_y)


def failed_checks(words, inline_build):
    """Codes of every check that the register set fails, in ascending order."""
    width = field(words["IN_SIZE"], 0, 11)
    height = field(words["IN_SIZE"], 16, 11)
    cols = field(words["GRID_SIZE"], 0, 8)
    rows = field(words["GRID_SIZE"], 16, 7)
    lattice = lattice_of(words)
    panel_w = field(words["PANEL_SIZE"], 0, 12)
    panel_h = field(words["PANEL_SIZE"], 16, 12)
    views = field(words["VIEW_CFG"], 0, 4)
    step_y = field(words["PANEL_STEP"], 16, 16)
    delay = field(words["OUT_DELAY"], 0, 6)
    margin = field(words["OUT_DELAY"], 16, 6)

    codes = []
    if (width > VIEW_MAX[0] or height > VIEW_MAX[1]
            or width < VIEW_MIN[0] or height < VIEW_MIN[1]):
        codes.append(regs.AMV_CFG_VIEW_SIZE)
    if not (GRID_COLS[0] <= cols <= GRID_COLS[1] and GRID_ROWS[0] <= rows <= GRID_ROWS[1]):
        codes.append(regs.AMV_CFG_GRID_SIZE)
    lattice_valid = 1 <= lattice.n <= LATTICE_N_MAX and gcd(lattice.a, lattice.n) == 1
    if not lattice_valid:
        codes.append(regs.AMV_CFG_LATTICE)
    if inline_build and words["IN_FORMAT"] & 1:
        codes.append(regs.AMV_CFG_PACKING)
    if inline_build:
        delay_code = inline.delay_error(delay, step_y, margin)
    else:
        delay_code = inline.CODE_DELAY if margin > inline.MARGIN_MAX else 0
    delay_code = delay_code or inline.bottom_error(margin, step_y, height, panel_h)
    if inline_build and wait_error(delay, margin, step_y):
        delay_code = inline.CODE_DELAY
    if delay_code:
        codes.append(regs.AMV_CFG_DELAY)
    if panel_w > PANEL_MAX[0] or panel_h > PANEL_MAX[1]:
        codes.append(regs.AMV_CFG_PANEL_SIZE)
    if views == 0 or views > VIEWS_MAX:
        codes.append(regs.AMV_CFG_VIEW_COUNT)

    # The limit needs a lattice that passes its own check
    if inline_build and lattice_valid and words["SIGMA2_DISP"] & 0xFFFF > antialias_limit(words):
        codes.append(regs.AMV_CFG_ANTIALIAS)
    if panel_step_error(field(words["PANEL_STEP"], 0, 16), step_y):
        codes.append(CODE_PANEL_STEP)
    return codes


def config_error(words, inline_build):
    """Code that ERROR_INFO reports for a register set, the lowest that fails, 0 when accepted."""
    codes = failed_checks(words, inline_build)
    return codes[0] if codes else 0
