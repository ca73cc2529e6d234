"""Inline frame schedule and output pacing"""

from bisect import bisect_left, bisect_right
from dataclasses import dataclass, field
from fractions import Fraction
from functools import lru_cache

import numpy as np

from . import input as scaler
from . import render

WARP_SLOTS = 3
WINDOW_ROWS = 48
TOKEN_MAX = 4094
STEP_ONE = 4096
DELAY_ROWS_MIN = 20
DELAY_ROWS_MAX = 32
MARGIN_MAX = 23
ROW_REACH = 7
LINE_PIXELS = 16384
BUFFER_LINES = 4

# Configuration error codes of the inline checks
CODE_TOP_BOTTOM = 4
CODE_DELAY = 5


@dataclass
class InputFrame:
    """One input frame as the stream presents it.

    size is any value that differs when the view or grid size differs, cut is
    the input line of an early start of frame (None for a complete frame),
    truncated marks a complete frame that the input flags as truncated (a line
    too long or too short, or a late start of frame), and solve_fails marks a
    frame whose solve fails or is aborted.
    """

    size: tuple = (0, 0)
    cut: int = None
    truncated: bool = False
    config_error: int = 0
    solve_fails: bool = False


@dataclass
class SlotPlan:
    """What slot n does with frame n, and the warp it renders with."""

    frame: int
    rendered: bool
    truncated: bool
    warp_from: int = None
    warp_slot: int = None
    solves: int = None
    solve_slot: int = None
    solve_complete: bool = False


@dataclass
class _Warp:
    frame: int
    slot: int
    size: tuple


def schedule(frames):
    """Slot plan of every input frame, one slot per input start of frame.

    Slot n analyses and renders frame n and solves frame n-1. The solve of
    slot n-1 is complete before slot n starts, so frame n latches the warp of
    frame n-2 when that one was solved and is of the same size, and the newest
    earlier one otherwise, or the identity warp.
    """
    plans = []
    newest = None
    running = None
    for index, frame in enumerate(frames):
        # Complete the solve of the previous slot
        if running is not None and running[1]:
            newest = running[0]
        running = None

        # Latch the render warp
        plan = SlotPlan(frame=index, rendered=frame.config_error == 0,
                        truncated=(frame.cut is not None or frame.truncated)
                        and frame.config_error == 0)
        rendered_slot = None
        if plan.rendered and newest is not None and newest.size == frame.size:
            plan.warp_from = newest.frame
            plan.warp_slot = newest.slot
            rendered_slot = newest.slot

        # Start the solve of the previous frame in a free slot
        if index > 0:
            previous = frames[index - 1]
            if previous.config_error == 0 and previous.cut is None and not previous.truncated:
                busy = {newest.slot if newest else None, rendered_slot}
                slot = min(s for s in range(WARP_SLOTS) if s not in busy)
                plan.solves = index - 1
                plan.solve_slot = slot
                plan.solve_complete = not previous.solve_fails
                running = (_Warp(index - 1, slot, previous.size), plan.solve_complete)
        plans.append(plan)
    return plans


def warp_lag(plans):
    """Frames between each rendered frame and the frame of its warp."""
    return [None if plan.warp_from is None else plan.frame - plan.warp_from
            for plan in plans]


# Frame ended early

def thumb_rows_arrived(cfg, cut_line):
    """Thumbnail vertex rows that a frame ended early in input line cut_line delivers.

    Input lines 0 to cut_line - 1 are complete. An analysis line leaves once
    view rows j and min(j + 1, H - 1) of both views have arrived, and the
    thumbnail row that it holds with it, so the rows whose analysis line needs
    a later input line never reach the detector.
    """
    out_h = cfg.size[1]
    rows_needed = np.minimum((scaler.positions(out_h, cfg.step_y, cfg.view_h) >> 12) + 1,
                             cfg.view_h - 1)
    _, ky = scaler.thumb_steps(cfg)
    lines = scaler.thumb_places(out_h, ky, cfg.grid_rows)
    return [row for row, line in enumerate(lines) if rows_needed[line] < cut_line]


def keep_arrived(stored, thumbs, rows, columns):
    """Stored thumbnail after a frame ended early: its arrived rows replace the stored ones.

    With no stored thumbnail of the same size there is nothing to keep the
    other rows from, and None is returned.
    """
    if stored is None or len(stored) != len(thumbs):
        return None
    kept = list(stored)
    for row in rows:
        kept[row * columns:(row + 1) * columns] = thumbs[row * columns:(row + 1) * columns]
    return kept


# Output pacing

def delay_error(delay_lines, step_y, margin):
    """Configuration error code of OUT_DELAY in the inline build, 0 when it is accepted.

    The line buffer is taken as BUFFER_LINES lines behind the last source row
    that the throttle lets start before the first retire, whatever the view
    width, and the first grant needs delay_lines lines.
    """
    rows = delay_lines * step_y
    if rows < DELAY_ROWS_MIN * STEP_ONE or rows > DELAY_ROWS_MAX * STEP_ONE or margin > MARGIN_MAX:
        return CODE_DELAY
    if step_y * (delay_lines - BUFFER_LINES - 1) >= (WINDOW_ROWS - margin) * STEP_ONE:
        return CODE_DELAY
    return 0


def bottom_error(margin, step_y, view_h, panel_h):
    """Configuration error code of a margin that keeps the last source row from starting.

    No row past the panel retires, so the last source row must start below
    the retire row PH plus the window. The rule holds in both builds.
    """
    if (step_y * (view_h - 1)) // STEP_ONE + margin >= panel_h + WINDOW_ROWS:
        return CODE_DELAY
    return 0


def nominal_row(step_y, line):
    """Nominal panel row of source row line."""
    return min((step_y * line) >> 12, TOKEN_MAX)


def grant_line(row, delay_lines, step_y, view_h):
    """Input lines received when panel row may first be granted."""
    line = delay_lines + (row * STEP_ONE) // step_y
    return min(line, view_h)


def retire_line(row, margin, step_y, view_h):
    """Source rows that every unit must have finished before row can retire."""
    for done in range(view_h):
        if row + margin < nominal_row(step_y, done):
            return done
    return view_h


def grant_times(delay_lines, step_y, view_h, panel_h, paced=False):
    """Input line at which each row is granted, as a real number.

    A sink that is always ready lets every row go as soon as the grant rule
    allows it. A sink paced at the panel rate takes step_y / 4096 rows a line,
    and the next grant waits for the row before it to leave.
    """
    times = []
    for row in range(panel_h):
        time = float(grant_line(row, delay_lines, step_y, view_h))
        if paced and times:
            time = max(time, times[-1] + STEP_ONE / step_y)
        times.append(time)
    return times


def render_slack(delay_lines, margin, step_y, view_h, panel_h, paced=False):
    """Smallest number of lines a render may lag before a granted row waits.

    Row R is granted at its grant time and retires once retire_line(R) source
    rows are rendered, so a render that finishes each source row within the
    slack of its arrival never makes a row wait. With an always-ready sink the
    rows after the last input line are all granted at once, so the slack there
    is zero and any render lag shows as waiting.
    """
    times = grant_times(delay_lines, step_y, view_h, panel_h, paced)
    return min(times[row] - retire_line(row, margin, step_y, view_h) for row in range(panel_h))


def throttle_slack(delay_lines, margin, step_y, view_h, panel_h):
    """Rows by which the window throttle clears a render that keeps pace.

    Source row y starts when nominal(y) + margin < retire row + 48. With the
    row complete after y + 1 lines and every row granted by then retired, the
    smallest gap over the frame is returned. A negative gap means that the
    throttle holds a render back, never that a contribution is dropped.
    """
    gaps = []
    for line in range(view_h):
        retired = sum(1 for row in range(panel_h)
                      if grant_line(row, delay_lines, step_y, view_h) <= line + 1)
        gaps.append(retired + WINDOW_ROWS - (nominal_row(step_y, line) + margin) - 1)
    return min(gaps)


def rules_progress(margin, step_y, view_h, panel_h):
    """Source rows started and rows retired when the token rule and the throttle stop.

    Every row is taken as granted and every started source row as finished at
    once, so only the two rules of the window hold the frame back. A unit
    starts source row y while nominal(y) + margin < retire row + 48, and row R
    retires once R + margin lies above the nominal row of every unit's next
    source row. The frame can finish when the result is (view_h, panel_h).
    """
    line = 0
    retired = 0
    while True:
        moved = False
        while line < view_h and nominal_row(step_y, line) + margin < retired + WINDOW_ROWS:
            line += 1
            moved = True
        token = nominal_row(step_y, line) if line < view_h else TOKEN_MAX
        while retired < panel_h and retired + margin < token:
            retired += 1
            moved = True
        if not moved:
            return line, retired


@lru_cache(maxsize=None)
def _nominal_rows(step_y, view_h):
    return tuple(nominal_row(step_y, line) for line in range(view_h))


@lru_cache(maxsize=None)
def _grant_lines(delay_lines, step_y, view_h, panel_h):
    return tuple(grant_line(row, delay_lines, step_y, view_h) for row in range(panel_h))


def inline_progress(delay_lines, margin, step_y, view_w, view_h, panel_h):
    """Lines received, source rows started and rows retired when an inline frame stops.

    The input takes a line of 2 x view_w pixels while the line buffer has room
    for it behind the render, and a started source row leaves the buffer at
    once. The render starts source row y once line y has arrived and the
    throttle lets it, and row R retires once grant_line has granted it and the
    token rule lets it. Each rule only moves its count forward, so each is
    taken to its limit in one step. The frame finishes when the result is
    (view_h, view_h, panel_h).
    """
    nominal = _nominal_rows(step_y, view_h)
    grants = _grant_lines(delay_lines, step_y, view_h, panel_h)
    room = LINE_PIXELS // (2 * view_w)
    received = started = retired = 0
    while True:
        before = (received, started, retired)

        # Fill the line buffer
        received = max(received, min(view_h, started + room))

        # Start the rows that have arrived and pass the throttle
        passing = bisect_left(nominal, retired + WINDOW_ROWS - margin)
        started = max(started, min(received, passing))

        # Retire the granted rows that pass the token rule
        token = nominal[started] if started < view_h else TOKEN_MAX
        granted = bisect_right(grants, received)
        retired = max(retired, min(granted, panel_h, token - margin))

        if (received, started, retired) == before:
            return before


def full_rate_progress(delay_lines, margin, step_y, view_h, panel_h, paced=True, render_lines=1):
    """Grant and retire time of every row, in input lines after the start of frame as exact
    fractions, under a render at full rate.

    Line y has arrived at time y + 1. A render at full rate takes one line period for each
    source row, so it starts source row y once line y has arrived, the row before it has ended
    and the throttle lets it (nominal(y) + margin < retired rows + 48), and ends it
    render_lines later. Row R retires, in order, once it is granted and R + margin lies above the token row,
    that is once retire_line(R) source rows have ended. No row past the panel retires, so a
    source row that the throttle holds on one ends the render there. Returns the grant times,
    the retire times (None for a row that never retires) and the source rows ended.
    """
    nominal = _nominal_rows(step_y, view_h)
    grants = []
    for row in range(panel_h):
        time = Fraction(grant_line(row, delay_lines, step_y, view_h))
        if paced and grants:
            time = max(time, grants[-1] + Fraction(STEP_ONE, step_y))
        grants.append(time)
    ends = []
    retires = []

    def retire_until(rows):
        """Retire times up to row rows - 1 from the source rows ended so far, False when a
        row needs a source row that has not ended."""
        while len(retires) < rows:
            row = len(retires)
            done = bisect_right(nominal, row + margin)
            if done > len(ends) or row >= panel_h:
                return False
            token = ends[done - 1] if done else Fraction(0)
            retires.append(max(grants[row], token, retires[-1] if retires else Fraction(0)))
        return True

    for line in range(view_h):
        start = max(Fraction(line + 1), ends[-1] if ends else Fraction(0))
        needed = nominal[line] + margin - WINDOW_ROWS + 1
        if needed > 0:
            if not retire_until(needed):
                break
            start = max(start, retires[needed - 1])
        ends.append(start + render_lines)
    retire_until(panel_h)
    retired = retires + [None] * (panel_h - len(retires))
    return grants, retired, len(ends)


def granted_waits(delay_lines, margin, step_y, view_h, panel_h, paced=True, render_lines=1):
    """Rows that wait after their grant for a render at full rate, with the lines each waits.
    A row that retires in the line period of its grant does not wait.

    Each such row counts in CNT_OUT_WAIT. A frame whose render stops counts its unretired rows
    with an infinite wait.
    """
    grants, retires, _ = full_rate_progress(delay_lines, margin, step_y, view_h, panel_h, paced,
                                            render_lines)
    waits = {}
    for row, (grant, retire) in enumerate(zip(grants, retires)):
        if retire is None:
            waits[row] = float("inf")
        elif retire > grant:
            waits[row] = retire - grant
    return waits


def truncated_rows(cut_line, delay_lines, margin, step_y, view_h, panel_h):
    """Most rows that a frame cut in input line cut_line can deliver.

    A row leaves only once granted and once source rows 0 to cut_line - 1,
    the last complete ones, pass it with the margin.
    """
    count = 0
    for row in range(panel_h):
        if (grant_line(row, delay_lines, step_y, view_h) > cut_line
                or retire_line(row, margin, step_y, view_h) > cut_line):
            break
        count += 1
    return count


# Row reach of the splat jobs

def job_rows(jobs, sigma2_disp):
    """First and last panel row that each non-token job can touch."""
    y = np.array([job.y for job in jobs], dtype=np.int64)
    j10 = np.array([job.j10 for job in jobs], dtype=np.int64)
    j11 = np.array([job.j11 for job in jobs], dtype=np.int64)
    centre = (y + 32) >> 6
    c11 = (render.SIGMA2_I_Q12 * (j10 * j10 + j11 * j11)) >> 24
    s11 = np.maximum(c11, 16 * sigma2_disp)
    reach = np.zeros(len(jobs), dtype=np.int64)
    for r in range(1, ROW_REACH + 1):
        reach += ((2 * r - 1) ** 2 * 4096 < 36 * s11).astype(np.int64)
    return centre - reach, centre + reach


@dataclass
class Reach:
    """Rows above and below its nominal row that a source row reaches."""

    above: int = 0
    below: int = 0
    rows_by_line: dict = field(default_factory=dict)

    def margin(self):
        return max(self.above, self.below)


def row_reach(unit_jobs, step_y, sigma2_disp, panel_h):
    """Reach of every source row over the four units' job streams.

    Jobs between two tokens belong to one source row. Rows outside the panel
    take no contribution and are left out.
    """
    reach = Reach()
    for jobs in unit_jobs:
        line = 0
        start = 0
        for index, job in enumerate(jobs + [render.SplatJob(eor=True)]):
            if not job.eor:
                continue
            chunk = [item for item in jobs[start:index] if not item.eor]
            if chunk:
                first, last = job_rows(chunk, sigma2_disp)
                first = np.clip(first, 0, panel_h - 1)
                last = np.clip(last, 0, panel_h - 1)
                nominal = nominal_row(step_y, line)
                reach.above = max(reach.above, int(nominal - first.min()))
                reach.below = max(reach.below, int(last.max() - nominal))
                low, high = reach.rows_by_line.get(line, (panel_h, -1))
                reach.rows_by_line[line] = (min(low, int(first.min())), max(high, int(last.max())))
            start = index + 1
            line += 1
    return reach


def splat_passes(jobs, ctx):
    """Passes of every non-token job, as the EWA unit takes them."""
    passes = []
    for job in jobs:
        if job.eor:
            continue
        passes.append(len(render.ewa_passes(job, ctx)))
    return passes


# Weight sums

@dataclass
class WeightSums:
    emitted: int
    retired: int
    late: int = 0
    early: int = 0
    discarded: int = 0

    def balanced(self):
        return self.emitted == self.retired + self.late + self.early + self.discarded


def full_frame_sums(emitted):
    """Sums of a complete frame with no drop: every emitted weight is retired."""
    return WeightSums(emitted=emitted, retired=emitted)
