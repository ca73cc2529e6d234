#!/usr/bin/env python3
"""Expected files of the inline top-level tests"""

import argparse
import fcntl
import hashlib
import inspect
import os
import sys
import time
from concurrent.futures import ProcessPoolExecutor
from dataclasses import dataclass, field, replace

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gen_e2e as e2e  # noqa: E402
from amv_model import clips, hexfile, microcode, render, warp_interp  # noqa: E402
from amv_model import config, inline  # noqa: E402
from amv_model import fpformat as fp  # noqa: E402

VIEW_W = e2e.VIEW_W
VIEW_H = e2e.VIEW_H
PANEL_W = e2e.PANEL_W
PANEL_H = e2e.PANEL_H
STEP_Y = 0x2000

# Pace the clip at the frame period its analysis needs. The saliency of a 256x144 analysis image
# takes 2 x 16 x 4 x 2 x 256 x 32 = 1,048,576 cycles a frame, which is 5,140 cycles for each of the
# 204 lines of a frame with its blanking, so a line of the clip takes 5,200 core cycles.
LINE_PERIOD = 5200
BLANK_LINES = 24


def frame_timing(height):
    """Line period and blank lines of a frame of another height at the clip's frame rate.

    The line period grows as the height shrinks and the blanking shrinks with it, as in the
    standard video timings. Both are rounded up, so the active lines and the whole frame take
    at least as long as those of a clip frame and the analysis gets its lines no faster.
    """
    period = -(-LINE_PERIOD * VIEW_H // height)
    blank = -(-BLANK_LINES * height // VIEW_H)
    return period, blank


# Panel line at the same ratio to the input line as at 1080p60 (4,400 panel cycles to 8,889 core
# cycles), two panel rows an input line
PANEL_PERIOD = LINE_PERIOD * 4400 // 8889

DELAY_MIN = 10
DELAY_MAX = 16
DELAY_DEFAULT = 12


@dataclass
class Case:
    """Input frames of one test: clip frame, early start of frame, delay.

    faults gives a stream fault per input frame as (kind, line, value): a line
    made longer by value pixels, a line cut short to value pixels, a line
    without its end of line, or value extra lines after the frame. sources
    takes a frame from another test source, sizes gives a frame another view
    size, and words the register set that a frame takes. writes are register
    accesses at an input line of a frame, as (frame, line, "w" or "r", name,
    value). aborted frames have their solve aborted at its deadline, and the
    warps of the frames in warps are checked in memory at the end. cuts
    gives further early starts of frame as (frame, line, pixel), and
    scene_cuts the frames that the model must flag as scene cuts.
    registers replaces the register set of every frame, the frames in blank
    are flat grey frames without features, and matches has CNT_MATCHES read
    at the start of every frame after the first. refused gives the frames
    sent with a register set that the configuration check refuses, as the
    register changes from the frame's own set, and margin replaces the margin
    found from the reach.
    """

    clips: tuple
    delay: int = DELAY_DEFAULT
    cut: tuple = None
    reset_frame: int = None
    faults: dict = field(default_factory=dict)
    sources: dict = field(default_factory=dict)
    sizes: dict = field(default_factory=dict)
    words: dict = field(default_factory=dict)
    writes: tuple = ()
    aborted: tuple = ()
    warps: tuple = ()
    failed: tuple = ()
    registers: dict = None
    blank: tuple = ()
    matches: bool = False
    cuts: tuple = ()
    scene_cuts: tuple = None
    refused: dict = field(default_factory=dict)
    margin: int = None


# Second register sets of the shadow and resolution change tests
LATTICE_SECOND = 1 | 3 << 4 | 5 << 8 | 9 << 12
LATTICE_THIRD = 2 | 3 << 4 | 7 << 8 | 9 << 12
ZERO_CODE_THIRD = 0x155
RESIZE = (256, 144)


def resized_words(width, height):
    return {
        "IN_SIZE": width | height << 16,
        "ANA_STEP": e2e.fixed(width / 256, 12) | e2e.fixed(height / 144, 12) << 16,
        "GRID_STEP": e2e.fixed(width / (e2e.GRID_COLS - 1), 8)
        | e2e.fixed(height / (e2e.GRID_ROWS - 1), 8) << 16,
        "GRID_RECIP": e2e.fixed((e2e.GRID_COLS - 1) / width, 16)
        | e2e.fixed((e2e.GRID_ROWS - 1) / height, 16) << 16,
    }


# The early start of frame comes in the middle of line 90, halfway through the render
TESTS = {
    "frames": Case(clips=(0, 1, 2, 3)),
    "sink_random": Case(clips=(0, 1, 2)),
    "delay_min": Case(clips=(0, 1), delay=DELAY_MIN),
    "delay_max": Case(clips=(0, 1), delay=DELAY_MAX),
    "input_gaps": Case(clips=(0, 1)),
    "full_rate": Case(clips=(0, 1), delay=DELAY_MAX),
    "early_sof": Case(clips=(0, 1), delay=DELAY_MIN, cut=(0, 90, 300)),
    "core_reset_video": Case(clips=(0, 1), reset_frame=0),
    "panel_reset_video": Case(clips=(0, 1), reset_frame=0),
    "config_error": Case(clips=(0,)),
    "inline_errors": Case(clips=(0, 1, 2, 3, 4),
                          faults={0: ("long", 40, 9), 1: ("short", 60, 400), 2: ("no_tlast", 100, 0),
                                  3: ("extra_line", 0, 1)}),
    "deadline": Case(clips=(0, 1, 2, 3), aborted=(1,), warps=(2,),
                     writes=((1, 170, "w", "WDOG_BUDGET", 2000), (2, 20, "w", "WDOG_BUDGET", 0))),
    "scene_cut": Case(clips=(0, 1, 2, 3), sources={1: ("mandelbrot", 0), 2: ("mandelbrot", 1),
                                                   3: ("mandelbrot", 2)}, warps=(1, 2)),
    "shadow": Case(clips=(0, 1, 2), words={1: {"LATTICE": LATTICE_SECOND}, 2: {"LATTICE": LATTICE_SECOND}},
                   writes=((0, 60, "w", "LATTICE", LATTICE_SECOND), (0, 60, "w", "COMMIT", 1),
                           (0, 61, "r", "COMMIT", 1), (1, 10, "r", "COMMIT", 0),
                           (1, 10, "r", "LATTICE", LATTICE_SECOND),
                           (1, 60, "w", "LATTICE", LATTICE_THIRD), (1, 60, "w", "COMMIT", 1),
                           (1, 60, "w", "ZERO_CODE", ZERO_CODE_THIRD), (1, 61, "r", "COMMIT", 0),
                           (2, 10, "r", "LATTICE", LATTICE_THIRD), (2, 10, "r", "COMMIT", 0))),
    "trunc_resize": Case(clips=(0, 1, 2, 3), cut=(1, 90, 300), sizes={2: RESIZE, 3: RESIZE},
                         words={2: resized_words(*RESIZE), 3: resized_words(*RESIZE)}, warps=(2,),
                         writes=tuple((1, 40, "w", name, value)
                                      for name, value in resized_words(*RESIZE).items())
                         + ((1, 40, "w", "COMMIT", 1),)),
    "por": Case(clips=(0, 1, 2), reset_frame=1),
    "deadline_sof": Case(clips=(0, 1, 2, 3), aborted=(1,), warps=(2,)),
    "early_end": Case(clips=(0, 1), delay=DELAY_MIN, cut=(0, 20, 0)),
    "short_band": Case(clips=(0, 1, 2), warps=(0, 1),
                       registers=e2e.register_words(grid_rows=e2e.SHORT_BAND_ROWS)),
    "nomatch": Case(clips=(0, 1, 2), blank=(1,), warps=(1,), matches=True),
    "baseline2": Case(clips=(0, 1, 2), warps=(0, 1),
                      registers=e2e.register_words(baseline=2.0, first=-0.5, last=1.5)),
}

# The testbench fails the solves of frames 1 and 2 with an illegal read and an illegal write
TESTS["illegal_axi"] = Case(clips=(0, 1, 2, 3, 4), failed=(1, 2), warps=(0, 3))

# Recovery after an early start of frame. Each cut comes after the solve running in its slot has
# ended. The cut of recovery_cut lies between the thumbnail rows of lines 84 and 96, so that the
# rows that arrived do not depend on the input's timing.
TESTS.update({
    "recovery_midline": Case(clips=(0, 1, 2), delay=DELAY_MIN, cut=(1, 40, 470)),
    "recovery_midframe": Case(clips=(0, 1, 2, 3), delay=DELAY_MIN, cut=(1, 90, 0), warps=(2,)),
    "recovery_double": Case(clips=(0, 1, 2, 3), delay=DELAY_MIN, cut=(1, 60, 200),
                            cuts=((2, 0, 6),)),
    "recovery_cut": Case(clips=(0, 1, 2), cut=(1, 90, 300),
                         sources={1: ("mandelbrot", 0), 2: ("mandelbrot", 1)}, scene_cuts=(2,),
                         writes=((2, 5, "r", "CNT_SCENE_CUT", 0),)),
    "recovery_late_solve": Case(clips=(0, 1, 2, 3), aborted=(1,), warps=(2,)),
})

# A frame without a solve, ended in line 2 with a 256x144 view size committed in line 1, then a
# frame at that size whose output frame has rows below the image, and the start of frame after it
TESTS["cut_resize"] = Case(clips=(0, 1, 2), cut=(0, 2, 0), sizes={1: RESIZE, 2: RESIZE},
                           words={1: resized_words(*RESIZE), 2: resized_words(*RESIZE)},
                           writes=tuple((0, 1, "w", name, value)
                                        for name, value in resized_words(*RESIZE).items())
                           + ((0, 1, "w", "COMMIT", 1),))

# The test lattice at its anti-aliasing limit and at 22 rows, the largest margin that the token and
# throttle rules accept at a step of 2 (from a delay of 13 lines), with a margin above 23 rows and a
# SIGMA2_DISP one above the limit in refused frames, and a valid frame after each of those
LIMIT_WORDS = dict(e2e.register_words(), SIGMA2_DISP=config.antialias_limit(e2e.register_words()))
LIMIT_DELAY = 13
LIMIT_MARGIN = 22
TESTS["limits"] = Case(clips=(2, 0, 3, 1), registers=LIMIT_WORDS, delay=LIMIT_DELAY, margin=LIMIT_MARGIN,
                       refused={0: {"OUT_DELAY": LIMIT_DELAY | (inline.MARGIN_MAX + 1) << 16},
                                2: {"SIGMA2_DISP": LIMIT_WORDS["SIGMA2_DISP"] + 1}})


def render_words(words):
    """Register words that the render reads, for the cache key."""
    names = ("IN_SIZE", "GRID_SIZE", "GRID_RECIP", "VIEW_CFG", "PANEL_SIZE", "PANEL_STEP",
             "LATTICE", "SIGMA2_DISP", "ZERO_CODE") + tuple(f"VIEW_K{v}" for v in range(9))
    return tuple(words[name] for name in names)


def model_digest():
    """Digest of the model code that a render depends on, so that a changed model renders again.

    Only the render models and the two render functions count, so that an edit elsewhere in the
    generators keeps the renders.
    """
    digest = hashlib.sha1()
    for path in ("dv/model/amv_model/render.py", "dv/model/amv_model/warp_interp.py",
                 "dv/model/amv_model/inline.py"):
        with open(os.path.join(ROOT, path), "rb") as handle:
            digest.update(handle.read())
    for function in (e2e.render_frame, render_fresh):
        digest.update(inspect.getsource(function).encode())
    digest.update(repr((PANEL_W, PANEL_H, STEP_Y, e2e.SCRATCH, e2e.CODE_TOLERANCE)).encode())
    return digest.hexdigest()


def cache_path(cache, key, frame):
    if not cache:
        return None
    digest = hashlib.sha1(repr((model_digest(), key)).encode())
    digest.update(np.ascontiguousarray(frame.left).tobytes())
    digest.update(np.ascontiguousarray(frame.right).tobytes())
    return os.path.join(cache, f"render_{digest.hexdigest()[:20]}.npz")


def identity_solve(rows=e2e.GRID_ROWS):
    return e2e.Solve([[0] * (e2e.GRID_COLS * rows)] * 4, None, True, 0, rows)


def render_job(frame, words, result, path):
    """Render one frame, or load it from the cache.

    Tests that run at the same time wait on one lock per render, so that each
    render is made once.
    """
    if not path:
        return render_fresh(frame, words, result, None)
    with open(path + ".lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        return render_fresh(frame, words, result, path)


def render_fresh(frame, words, result, path):
    if path and os.path.exists(path):
        data = np.load(path)
        return (data["codes"], data["float_codes"], int(data["emitted"]), float(data["share"]),
                data["reach"].tolist(), data["passes"].tolist())
    codes, float_codes, emitted, share = e2e.render_frame(frame, words, result)
    cfg = warp_interp.WarpConfig.from_registers(words, scratch=e2e.SCRATCH, slot=result.slot)
    valid = not result.failed
    problems = np.array(result.words, dtype=np.int64).reshape(4, *e2e.grid_shape(words))
    jobs = warp_interp.interpolate(cfg, problems if valid else None, frame.left, frame.right,
                                   valid=valid)
    reach = inline.row_reach(jobs, STEP_Y, words["SIGMA2_DISP"], PANEL_H)
    passes = np.bincount(inline.splat_passes(jobs[0][:4 * VIEW_W * 3], render.RenderContext(
        PANEL_W, PANEL_H, render.Lattice.from_word(words["LATTICE"]), words["SIGMA2_DISP"])))
    if path:
        temporary = path + f".{os.getpid()}.npz"
        np.savez(temporary, codes=codes, float_codes=float_codes, emitted=emitted, share=share,
                 reach=np.array([reach.above, reach.below]), passes=passes)
        os.replace(temporary, path)
    return codes, float_codes, emitted, share, [reach.above, reach.below], passes.tolist()


def frame_misses(codes, float_codes):
    return render.compare_frames(np.asarray(codes).reshape(PANEL_H, 3 * PANEL_W),
                                 np.asarray(float_codes).reshape(PANEL_H, 3 * PANEL_W),
                                 e2e.CODE_TOLERANCE)


class Generator:
    def __init__(self, folder, cache, jobs):
        self.folder = folder
        self.cache = cache
        self.jobs = jobs
        self.words = e2e.register_words()
        self.views = None

    def path(self, name):
        return os.path.join(self.folder, name)

    def clip_frames(self, count):
        if self.views is None or len(self.views) < count:
            self.views = e2e.clip_views(max(count, 4))
        return [e2e.make_frame(index, self.views[index], False) for index in range(count)]

    @staticmethod
    def source_frame(source, clip, size, index):
        """Frame clip of a test source at a view size, packed as the clip frames are."""
        width, height = size
        left = clips.source_frames(source, clip + 1, width, height)[clip]
        packed = clips.pack_frame(left, clips.right_view(left, clips.Shift())).astype(np.int64)
        return e2e.Frame(index, packed[:, :width], packed[:, width:], False, 0, 0)

    @staticmethod
    def flat_frame(index):
        """Grey frame without features, packed as the clip frames are."""
        grey = np.full((VIEW_H, VIEW_W, 3), 128, dtype=np.uint8)
        packed = clips.pack_frame(grey, clips.right_view(grey, clips.Shift())).astype(np.int64)
        return e2e.Frame(index, packed[:, :VIEW_W], packed[:, VIEW_W:], False, 0, 0)

    @staticmethod
    def match_reads(case, stream, plans):
        """Reads of CNT_MATCHES at the start of each frame, which hold the count of the frame before."""
        if not case.matches:
            return ()
        reads = []
        for plan in plans[1:]:
            before = stream[plan.frame - 1]
            reads.append((plan.frame, 0, "r", "CNT_MATCHES", before.matches))
            print(f"gen: CNT_MATCHES read at the start of input frame {plan.frame}, expected "
                  f"{before.matches}", flush=True)
        return tuple(reads)

    @staticmethod
    def check_nomatch(case, stream, results):
        """Stop unless the flat frames have no matches and solve to the regular grid."""
        for index in case.blank:
            if stream[index].matches != 0:
                raise SystemExit(f"gen: flat input frame {index} has {stream[index].matches} matches")
            if index not in results:
                continue
            largest = max(abs(fp.signed(word & 0xFFFF_FFFF, 32)) for problem in results[index].words
                          for word in problem) / (1 << e2e.WARP_FRAC)
            print(f"gen: warp of flat input frame {index} lies within {largest:.4f} pixel of the "
                  "regular grid", flush=True)
            if largest >= 0.5:
                raise SystemExit(f"gen: the warp of flat input frame {index} is not the regular grid")
        if all(stream[index].matches == 0 for index in range(len(stream))):
            raise SystemExit("gen: no input frame has matches, so CNT_MATCHES proves nothing")

    @staticmethod
    def faulted_frame(frame, fault):
        """Frame stream that the input makes of a frame with a fault, and its name suffix."""
        kind, line, value = fault
        width = frame.left.shape[1]
        height = frame.left.shape[0]
        stream = np.concatenate([frame.left, frame.right], axis=1)
        if kind == "short":
            stream[line, value:] = 0
        elif kind == "no_tlast":
            stream[line + 1:height - 1] = stream[line + 2:].copy()
            stream[height - 1] = 0
        else:
            return frame, ""
        return replace(frame, left=stream[:, :width].copy(), right=stream[:, width:].copy()), "_" + kind

    def frame_words(self, case, index):
        return dict(self.words, **case.words.get(index, {}))

    @staticmethod
    def ended_early(scene, frame, words, cut_line):
        """Keep the thumbnail rows of a frame ended early, which is not compared.

        The next frame is compared with these rows and the stored rows of the
        frame before for the rest.
        """
        cfg = e2e.input_config(words, 0, 0)
        rows = inline.thumb_rows_arrived(cfg, cut_line)
        scene.stored = inline.keep_arrived(scene.stored, frame.thumbs, rows, cfg.grid_cols)
        print(f"gen: input frame {frame.index} ended early in line {cut_line}: thumbnail rows "
              f"{rows[0] if rows else '-'} to {rows[-1] if rows else '-'} kept", flush=True)
        return False

    def solves(self, case, frames, plans, cuts=None):
        """Warps of the frames that the plans solve, in slot order, from the model.

        The temporal term of a solve pulls toward the newest complete warp, so
        an aborted solve leaves the previous warp in place. A warp of another
        view size counts as absent. A frame ended early in a line of cuts
        updates only the thumbnail rows that arrived.
        """
        cuts = cuts or {}
        scene = e2e.SceneCut()
        results = {}
        previous = None
        previous_size = None
        needed = {plan.warp_from for plan in plans if plan.warp_from is not None} | set(case.warps)
        if not needed and not cuts:
            return results
        for plan in plans:
            if not plan.rendered:
                continue
            frame = frames[plan.frame]
            words = self.frame_words(case, plan.frame)
            e2e.analyse(frame, words, plan.frame % 2)
            if plan.frame in cuts:
                frame.cut = self.ended_early(scene, frame, words, cuts[plan.frame][0])
            else:
                frame.cut = scene.check(frame.thumbs, words["SCENE_CUT"])
            e2e.log_frame(frame)
        # Skip the solves when no warp is checked or rendered
        if not needed:
            return results
        for plan in plans:
            if plan.solves is None or plan.solves > max(needed):
                continue
            if plan.solves in case.aborted:
                print(f"gen: solve of input frame {plan.solves} aborted at its deadline, warp slot "
                      f"{plan.solve_slot} left incomplete", flush=True)
                continue
            if plan.solves in case.failed:
                print(f"gen: solve of input frame {plan.solves} fails, warp slot {plan.solve_slot} "
                      "left incomplete", flush=True)
                continue
            frame = frames[plan.solves]
            words = self.frame_words(case, plan.solves)
            size = case.sizes.get(plan.solves, (VIEW_W, VIEW_H))
            if previous is not None and previous_size != size:
                print(f"gen: the newest warp is of another view size, so the solve of input frame "
                      f"{plan.solves} pulls toward the regular grid", flush=True)
                previous = None
            result = e2e.solve(frame, words, previous, plan.solve_slot, True)
            e2e.log_solve(frame, result, True)
            if frame.cut:
                frame.cut = False
                kept = e2e.solve(frame, words, previous, plan.solve_slot, True)
                frame.cut = True
                if kept.words == result.words:
                    raise SystemExit(f"gen: the temporal term leaves the warp of input frame {plan.solves} "
                                     "unchanged, so a scene cut would not show")
                print(f"gen: input frame {plan.solves} is a scene cut, and its warp with the temporal "
                      "term differs", flush=True)
            if not result.failed:
                previous = result
                previous_size = size
            results[plan.solves] = result
        return results

    def refusals(self, case):
        """Register change and code of each refused frame, the code from the model's check."""
        if case.refused and case.margin is None:
            raise SystemExit("gen: a test with refused frames needs a fixed margin")
        out = {}
        for index, changes in case.refused.items():
            if len(changes) != 1:
                raise SystemExit(f"gen: refused frame {index} must change one register")
            name, value = next(iter(changes.items()))
            words = dict(self.frame_words(case, index), OUT_DELAY=case.delay | case.margin << 16)
            if config.config_error(words, inline_build=True):
                raise SystemExit(f"gen: the set of refused frame {index} fails before its change")
            code = config.config_error(dict(words, **changes), inline_build=True)
            if code == 0:
                raise SystemExit(f"gen: the model accepts the set of refused frame {index}")
            out[index] = (name, value, code)
        return out

    def config_cases(self, delay, margin):
        """SIGMA2_DISP one above the limit, alone and with a margin above the largest, and their codes."""
        words = dict(self.words, OUT_DELAY=delay | margin << 16)
        high = config.antialias_limit(words) + 1
        cases = dict(sigma2_high=high,
                     code_sigma2_high=config.config_error(dict(words, SIGMA2_DISP=high), True),
                     code_sigma2_margin=config.config_error(
                         dict(words, SIGMA2_DISP=high, OUT_DELAY=delay | (inline.MARGIN_MAX + 1) << 16),
                         True))
        print(f"gen: SIGMA2_DISP {high} is one above the limit of LATTICE 0x{words['LATTICE']:04x}, code "
              f"{cases['code_sigma2_high']}, and {cases['code_sigma2_margin']} with a margin of "
              f"{inline.MARGIN_MAX + 1} rows", flush=True)
        return cases

    def write_common(self, delay, margin):
        program = microcode.load_program(e2e.PROGRAM)
        hexfile.write_words(self.path("program.hex"), program, "microcode image", 64)
        words = dict(self.words, OUT_DELAY=delay | margin << 16)
        with open(self.path("registers.txt"), "w") as handle:
            handle.write("// shadow register offset and value\n")
            for name, value in words.items():
                handle.write(f"{e2e.register_offset(name):04x} {value:08x}\n")

    def write_warp(self, name, result):
        values = [word & 0xFFFF_FFFF for problem in range(4) for word in result.words[problem]]
        hexfile.write_words(self.path(f"warp_{name}.hex"), values,
                            f"warp in slot {result.slot}: problems 0 to 3, column-major vertices")

    def run(self, test):
        case = TESTS[test]
        if case.registers is not None:
            self.words = dict(case.registers)
        frames = self.clip_frames(max(case.clips) + 1)
        stream = []
        for index, clip in enumerate(case.clips):
            if index in case.blank:
                stream.append(self.flat_frame(300 + index))
            elif index in case.sources:
                source, number = case.sources[index]
                stream.append(self.source_frame(source, number, (VIEW_W, VIEW_H), 100 + number))
            elif index in case.sizes:
                stream.append(self.source_frame(e2e.SOURCE, clip, case.sizes[index], 200 + clip))
            else:
                stream.append(frames[clip])
        sent = list(stream)

        # Frame streams as the input passes them on, and the frames that it flags
        cuts = {}
        if case.cut is not None:
            cuts[case.cut[0]] = case.cut[1:]
        for index, line, pixel in case.cuts:
            cuts[index] = (line, pixel)
        suffixes = [""] * len(stream)
        inputs = [inline.InputFrame(size=case.sizes.get(index, (VIEW_W, VIEW_H))) for index in range(len(stream))]
        for index, fault in case.faults.items():
            stream[index], suffixes[index] = self.faulted_frame(stream[index], fault)
            kind = fault[0]
            if kind in ("long", "short"):
                inputs[index].truncated = True
            elif kind == "no_tlast":
                cuts[index] = (stream[index].left.shape[0] - 1, 0)
            elif kind == "extra_line" and index + 1 < len(stream):
                inputs[index + 1].truncated = True
        for index, (line, _) in cuts.items():
            inputs[index].cut = line
        for index in case.aborted:
            inputs[index].solve_fails = True
        for index in case.failed:
            inputs[index].solve_fails = True
        refusals = self.refusals(case)
        for index, (_, _, code) in refusals.items():
            inputs[index].config_error = code

        # Slot plan; a reset starts the schedule again, so its frame renders with no warp
        plans = inline.schedule(inputs)
        if case.reset_frame is not None and test in ("core_reset_video", "por"):
            after = inline.schedule(inputs[case.reset_frame + 1:])
            for plan in after:
                plan.frame += case.reset_frame + 1
                if plan.warp_from is not None:
                    plan.warp_from += case.reset_frame + 1
                if plan.solves is not None:
                    plan.solves += case.reset_frame + 1
            plans = plans[:case.reset_frame + 1] + after
        print(f"gen: {test}: clip frames {list(case.clips)}, delay {case.delay} lines, "
              f"warp lag {inline.warp_lag(plans)}, truncated {[plan.truncated for plan in plans]}",
              flush=True)
        if test == "config_error":
            plans = []
        results = self.solves(case, stream, plans, cuts)
        if case.blank:
            self.check_nomatch(case, stream, results)
        if case.scene_cuts is not None:
            flagged = tuple(index for index, frame in enumerate(stream[:len(plans)]) if frame.cut)
            if flagged != case.scene_cuts:
                raise SystemExit(f"gen: the model flags scene cuts at {flagged}, expected {case.scene_cuts}")

        # Renders, from the cache where they were made before
        names, tasks = [], []
        for plan in plans:
            if not plan.rendered or (plan.frame in cuts and cuts[plan.frame][0] == 0):
                continue
            frame = stream[plan.frame]
            words = self.frame_words(case, plan.frame)
            source = None if plan.warp_from is None else plan.warp_from
            result = identity_solve(e2e.grid_shape(words)[1]) if source is None else results[plan.warp_from]
            label = f"f{frame.index}{suffixes[plan.frame]}"
            name = label + ("_id" if source is None else f"_w{stream[source].index}")
            if words != self.words:
                name += f"_set{plan.frame}"
            key = (label, source, render_words(words),
                   None if source is None else tuple(map(tuple, result.words)))
            names.append(name)
            tasks.append((frame, words, result, cache_path(self.cache, key, frame)))
        with ProcessPoolExecutor(max_workers=self.jobs) as pool:
            outputs = list(pool.map(render_job, *zip(*tasks))) if tasks else []

        # Margin from the reach of every rendered frame
        above = max([out[4][0] for out in outputs], default=0)
        below = max([out[4][1] for out in outputs], default=0)
        margin = max(above, below + 1) if outputs else 8
        if case.margin is not None:
            if case.margin < margin:
                raise SystemExit(f"gen: the reach needs a margin of {margin} rows, above {case.margin}")
            margin = case.margin
        render_slack = inline.render_slack(case.delay, margin, STEP_Y, VIEW_H, PANEL_H, paced=True)
        throttle = inline.throttle_slack(case.delay, margin, STEP_Y, VIEW_H, PANEL_H)
        print(f"gen: rows reached above {above}, below {below}, margin {margin}, render slack at the panel rate "
              f"{render_slack} lines, throttle slack {throttle} rows", flush=True)
        if inline.delay_error(case.delay, STEP_Y, margin):
            raise SystemExit(f"gen: delay {case.delay} with margin {margin} is out of range")

        # Expected frames and the frame list
        self.write_common(case.delay, margin)
        for index, frame in enumerate(sent):
            hexfile.write_words(self.path(f"in_{index}.hex"),
                                np.concatenate([frame.left, frame.right], axis=1).ravel(),
                                f"input frame {index} (clip frame {frame.index}), "
                                f"{2 * frame.left.shape[1]}x{frame.left.shape[0]}")
        entries = {}
        for plan in plans:
            if plan.frame in cuts and cuts[plan.frame][0] == 0:
                entries[plan.frame] = f"{plan.frame} 0 {cuts[plan.frame][1]} none 0 0"
                print(f"gen: frame {plan.frame} ends in line 0 and has no output row", flush=True)
        rendered = [plan for plan in plans
                    if plan.rendered and not (plan.frame in cuts and cuts[plan.frame][0] == 0)]
        for plan, name, out in zip(rendered, names, outputs):
            codes, float_codes, emitted, share, _, passes = out
            hexfile.write_words(self.path(f"out_{name}.hex"), e2e.pixel_words(codes),
                                "bit-accurate panel frame, row by row")
            hexfile.write_words(self.path(f"float_{name}.hex"), e2e.pixel_words(float_codes),
                                "float64 EWA panel frame, row by row")
            compare = frame_misses(codes, float_codes)
            rows = PANEL_H
            cut_line, cut_pixel = -1, -1
            if plan.frame in cuts:
                cut_line, cut_pixel = cuts[plan.frame]
                height = stream[plan.frame].left.shape[0]
                rows = inline.truncated_rows(cut_line, case.delay, margin, STEP_Y, height, PANEL_H)
            entries[plan.frame] = f"{plan.frame} {cut_line} {cut_pixel} {name} {rows} {emitted}"
            print(f"gen: frame {plan.frame} renders {name}: emitted weight {emitted}, "
                  f"{rows} rows, model within {e2e.CODE_TOLERANCE} codes of float64 "
                  f"{share * 100:.3f}% ({compare.miss_count} misses), passes per splat of "
                  f"unit 0 in the first rows {passes}", flush=True)
        lines = ["// input frame, cut line, cut pixel, expected output, most rows, emitted weight"]
        lines += [entries[frame] for frame in sorted(entries)]
        if test == "config_error":
            lines.append("0 -1 -1 none 0 0")
        with open(self.path("frames.txt"), "w") as handle:
            handle.write("\n".join(lines) + "\n")

        # Stream faults, register accesses during frames and warps to check in memory
        with open(self.path("faults.txt"), "w") as handle:
            handle.write("// input frame, fault, line, value; flagged marks a frame flagged truncated\n")
            for index, (kind, line, value) in sorted(case.faults.items()):
                handle.write(f"{index} {kind} {line} {value}\n")
            for index, frame in enumerate(inputs):
                if frame.truncated and index not in case.faults:
                    handle.write(f"{index} flagged 0 0\n")
        with open(self.path("writes.txt"), "w") as handle:
            handle.write("// input frame, input line, w or r, register offset, value\n")
            for index, line, access, name, value in case.writes + self.match_reads(case, stream, plans):
                handle.write(f"{index} {line} {access} {e2e.register_offset(name):04x} {value:08x}\n")
        with open(self.path("refused.txt"), "w") as handle:
            handle.write("// input frame, register offset, value, configuration error code\n")
            for index, (name, value, code) in sorted(refusals.items()):
                handle.write(f"{index} {e2e.register_offset(name):04x} {value:08x} {code}\n")
                print(f"gen: input frame {index} is refused with code {code}, {name} 0x{value:08x}",
                      flush=True)
        with open(self.path("warps.txt"), "w") as handle:
            handle.write("// warp name and its slot\n")
            for index in case.warps:
                name = f"f{stream[index].index}"
                self.write_warp(name, results[index])
                handle.write(f"{name} {results[index].slot}\n")
                print(f"gen: warp of input frame {index} expected in slot {results[index].slot}", flush=True)

        meta = dict(view_w=VIEW_W, view_h=VIEW_H, panel_w=PANEL_W, panel_h=PANEL_H,
                    scratch=e2e.SCRATCH, delay=case.delay, margin=margin, step_y=STEP_Y,
                    line_period=LINE_PERIOD, blank_lines=BLANK_LINES, panel_period=PANEL_PERIOD,
                    frames=len(stream), delay_low=DELAY_MIN - 1, delay_high=DELAY_MAX + 1,
                    margin_high=inline.MARGIN_MAX + 1, render_slack=render_slack,
                    grid_cols=e2e.GRID_COLS, grid_rows=e2e.grid_shape(self.words)[1],
                    scene_cuts=sum(1 for frame in stream[:len(plans)] if frame.cut))
        if case.matches:
            meta["matches_last"] = stream[len(plans) - 1].matches
        if test == "config_error":
            meta.update(self.config_cases(case.delay, margin))
        for index, (width, height) in case.sizes.items():
            period, blank = frame_timing(height)
            meta[f"view_w_{index}"] = width
            meta[f"view_h_{index}"] = height
            meta[f"line_period_{index}"] = period
            meta[f"blank_lines_{index}"] = blank
            print(f"gen: input frame {index} is {width}x{height}, sent at {period} cycles a line "
                  f"with {blank} blank lines, {(height + blank) * period} cycles a frame against "
                  f"{(VIEW_H + BLANK_LINES) * LINE_PERIOD}", flush=True)
        with open(self.path("meta.txt"), "w") as handle:
            for key, value in meta.items():
                handle.write(f"{key} {int(value)}\n")


# Target run at 1080p geometry

TARGET_W = 1920
TARGET_H = 1080
TARGET_PANEL_W = 3840
TARGET_PANEL_H = 2160
TARGET_GRID = (192, 108)
TARGET_LINES = 96
TARGET_DROPPED_LINES = 1
TARGET_END_LINES = 1
TARGET_LINE_PERIOD = 8889
TARGET_BLANK_LINES = 45
TARGET_PANEL_PERIOD = 4400
TARGET_KEYSTONE = 11.0

# Largest margin that the configuration check accepts in either build
MARGIN_SUPPORTED = 23

# The band renders at the anti-aliasing limit of its lattice, where a splat at the floor just
# fits one pass, and at baseline scale 1 with the nine views from 0 to 1
TARGET_BASELINE = 1.0
TARGET_BAND_WORDS = ["VIEW_CFG", "SIGMA2_DISP"] + [f"VIEW_K{view}" for view in range(9)]


def target_words(views, baseline=1.0, sigma2_disp=None):
    words = e2e.register_words()
    cols, rows = TARGET_GRID
    words.update({
        "IN_SIZE": TARGET_W | TARGET_H << 16,
        "IN_FORMAT": 0,
        "ANA_STEP": e2e.fixed(TARGET_W / 512, 12) | e2e.fixed(TARGET_H / 288, 12) << 16,
        "GRID_SIZE": cols | rows << 16,
        "GRID_STEP": e2e.fixed(TARGET_W / (cols - 1), 8) | e2e.fixed(TARGET_H / (rows - 1), 8) << 16,
        "GRID_RECIP": e2e.fixed((cols - 1) / TARGET_W, 16) | e2e.fixed((rows - 1) / TARGET_H, 16) << 16,
        "MATCH_CFG": 64 | 4 << 16 | 2 << 24,
        "VIEW_CFG": views | e2e.fixed(baseline, 12) << 16,
        "PANEL_SIZE": TARGET_PANEL_W | TARGET_PANEL_H << 16,
    })
    if sigma2_disp is not None:
        words["SIGMA2_DISP"] = sigma2_disp
    return words


# Largest SIGMA2_DISP that the inline build accepts, by N and the lattice's row step
ANTIALIAS_LIMIT = {
    (1, 0): 38, (2, 0): 64, (2, 1): 64, (3, 0): 95, (3, 1): 133, (3, 2): 133,
    **{(4, step): 177 for step in range(4)},
    (5, 0): 177, (5, 1): 177, (5, 4): 177, (5, 2): 228, (5, 3): 228,
    (6, 0): 228, (6, 3): 228, **{(6, step): 285 for step in (1, 2, 4, 5)},
    **{(7, step): 348 for step in range(7)}, **{(8, step): 348 for step in range(8)},
    (9, 0): 348, **{(9, step): 417 for step in range(1, 9)},
}


def row_step(lattice):
    """Subpixel columns by which the first column of a view moves from one panel row to the next."""
    return next(step for step in range(lattice.n) if (lattice.a * step + lattice.b) % lattice.n == 0)


def antialias_limit(words):
    lattice = render.Lattice.from_word(words["LATTICE"])
    return ANTIALIAS_LIMIT[(lattice.n, row_step(lattice))]


def floor_passes(lattice, sigma2_disp):
    """Most EWA passes of a splat at the floor, over every subpixel column and row residue.

    The Jacobian is a panel step of 2, whose own covariance lies below every floor from 38 up.
    """
    ctx = render.RenderContext(TARGET_PANEL_W, TARGET_PANEL_H, lattice, sigma2_disp)
    step = 2 << render.JAC_FRAC
    most = 0
    for x in range(64 * 600, 64 * 600 + 64 * lattice.n, 8):
        for y in range(64 * 600, 64 * 600 + 64 * lattice.n, 16):
            for view in range(lattice.n):
                job = render.SplatJob(x=x, y=y, j00=step, j11=step, view=view)
                most = max(most, len(render.ewa_passes(job, ctx)))
    return most


def check_antialias(words, what):
    """Check that SIGMA2_DISP is the limit of its lattice and that the model packs a splat at that
    floor into one pass and one above it into more."""
    lattice = render.Lattice.from_word(words["LATTICE"])
    limit = antialias_limit(words)
    at_limit = floor_passes(lattice, limit)
    above = floor_passes(lattice, limit + 1)
    print(f"gen: {what}: SIGMA2_DISP {words['SIGMA2_DISP']}, limit of the lattice {limit} "
          f"(N {lattice.n}, row step {row_step(lattice)}); a splat at the floor takes at most "
          f"{at_limit} passes at the limit and {above} one above it", flush=True)
    if words["SIGMA2_DISP"] != limit:
        raise SystemExit(f"gen: {what}: SIGMA2_DISP {words['SIGMA2_DISP']} is not the limit {limit}")
    if at_limit != 1 or above < 2:
        raise SystemExit(f"gen: {what}: {limit} is not the model's one-pass limit")


def target_right(left, shift):
    height, width = left.shape[:2]
    y, x = np.mgrid[0:height, 0:width].astype(float)
    disparity, vertical = shift.fields(x, y, width, height)
    sampled = clips.bilinear(left, x + disparity, y - vertical)
    return np.clip(np.floor(sampled + 0.5), 0, 255).astype(np.uint8)


def most_passes(ctx):
    """Passes of a splat whose box is at its row and column limits."""
    per_row = 1 + sum(1 for j in range(1, render.COLUMN_REACH + 1)
                      if ctx.lattice.n * j <= 2 * render.COLUMN_REACH)
    rows_per_pass = render.LANES // per_row
    return -(-(2 * render.ROW_REACH + 1) // rows_per_pass)


def line_passes(chunk, ctx):
    return np.bincount(inline.splat_passes(chunk, ctx), minlength=most_passes(ctx) + 1)


def band_jobs(words, keystone, lines=TARGET_LINES):
    """Splat jobs of the band lines of every unit under the warp that the known shift implies.

    The solved warp takes each view halfway toward the other, so half the known disparity and
    vertical shift stand in for it here.
    """
    cols, rows = TARGET_GRID
    cfg = warp_interp.WarpConfig.from_registers(dict(words, IN_SIZE=TARGET_W | lines << 16))
    shift = clips.Shift(near=36.0, far=12.0, keystone=keystone)
    column, row = np.meshgrid(np.arange(cols), np.arange(rows), indexing="ij")
    x = column * TARGET_W / (cols - 1)
    y = row * TARGET_H / (rows - 1)
    disparity, vertical = shift.fields(x, y, TARGET_W, TARGET_H)
    displacement = np.stack([-disparity / 2, vertical / 2, disparity / 2, -vertical / 2])
    problems = warp_interp.warp_words(displacement)
    texture = np.zeros((lines, TARGET_W), dtype=np.int64)
    return warp_interp.interpolate(cfg, problems, texture, texture)


def band_margin(words, units):
    reach = inline.row_reach(units, STEP_Y, words["SIGMA2_DISP"], TARGET_PANEL_H)
    return reach, max(reach.above, reach.below + 1)


def unit_lines(jobs):
    """Jobs of each source line of one unit's stream, tokens left out."""
    lines = []
    start = 0
    for index, job in enumerate(jobs + [render.SplatJob(eor=True)]):
        if job.eor:
            lines.append(jobs[start:index])
            start = index + 1
    return lines[:TARGET_LINES]


def band_passes(words, units, jobs):
    """EWA passes of every splat of the band, as counts by passes for each unit and line."""
    ctx = render.RenderContext(TARGET_PANEL_W, TARGET_PANEL_H,
                               render.Lattice.from_word(words["LATTICE"]), words["SIGMA2_DISP"])
    chunks = [chunk for unit in units for chunk in unit_lines(unit)]
    with ProcessPoolExecutor(max_workers=jobs) as pool:
        counts = list(pool.map(line_passes, chunks, [ctx] * len(chunks), chunksize=8))
    return np.array(counts).reshape(len(units), TARGET_LINES, -1), most_passes(ctx)


def double_baseline_words():
    """Nine views from -0.5 to 1.5 at twice the baseline, each from its nearer source."""
    double = e2e.register_words(baseline=2.0, first=-0.5, last=1.5)
    words = target_words(9)
    words.update({name: double[name] for name in TARGET_BAND_WORDS if name != "SIGMA2_DISP"})
    words["SIGMA2_DISP"] = antialias_limit(words)
    return words


def double_baseline_keystone():
    """Margin of twice the baseline at the target keystone, and the largest whole keystone whose
    margin is within the supported range."""
    words = double_baseline_words()
    margins = {}
    keystone = int(TARGET_KEYSTONE)
    while keystone >= 0:
        margins[keystone] = band_margin(words, band_jobs(words, float(keystone)))[1]
        print(f"gen: twice the baseline at SIGMA2_DISP {words['SIGMA2_DISP']} and keystone {keystone}: "
              f"margin {margins[keystone]}", flush=True)
        if margins[keystone] <= MARGIN_SUPPORTED:
            break
        keystone -= 1
    return margins[int(TARGET_KEYSTONE)], keystone


def generate_target(folder, jobs):
    start = time.time()
    lefts = clips.source_frames(e2e.SOURCE, 5, TARGET_W, TARGET_H, "1920x1080")
    shift = clips.Shift(near=36.0, far=12.0, keystone=TARGET_KEYSTONE)
    # Frame 0 is solved, frame 1 is dropped at the port, frames 2 and 3 are measured and frame 4
    # ends frame 3
    lines_sent = (TARGET_H, TARGET_DROPPED_LINES, TARGET_LINES, TARGET_LINES, TARGET_END_LINES)
    for index, left in enumerate(lefts):
        packed = clips.pack_frame(left, target_right(left, shift)).astype(np.int64)
        lines = lines_sent[index]
        hexfile.write_words(os.path.join(folder, f"in_{index}.hex"), packed[:lines].ravel(),
                            f"target input frame {index}, {2 * TARGET_W}x{lines}")
        print(f"gen: target frame {index} written, {lines} lines", flush=True)

    # Check the band's anti-aliasing against the model's one-pass rule
    words = target_words(9)
    band = target_words(9, TARGET_BASELINE, antialias_limit(target_words(9)))
    check_antialias(band, "target band")

    # Reach of the band
    units = band_jobs(band, TARGET_KEYSTONE)
    reach, margin = band_margin(band, units)
    print(f"gen: band at baseline scale {TARGET_BASELINE} and keystone {TARGET_KEYSTONE}: rows reached "
          f"above {reach.above}, below {reach.below}, margin {margin}", flush=True)

    # Count the splats that take more than one pass
    passes, most = band_passes(band, units, jobs)
    for line in range(0, TARGET_LINES, 16):
        print(f"gen: band line {line}: splats of unit 0 by passes {passes[0, line].tolist()}", flush=True)
    by_unit = passes.sum(axis=1)
    for unit, counts in enumerate(by_unit):
        print(f"gen: band of {TARGET_LINES} lines: splats of unit {unit} by passes {counts.tolist()}, "
              f"{int(counts[2:].sum())} of {int(counts[1:].sum())} inside the panel take more than one",
              flush=True)
    multi = [int(counts[2:].sum()) for counts in by_unit]
    inside = [int(counts[1:].sum()) for counts in by_unit]
    print(f"gen: band of {TARGET_LINES} lines: {sum(multi)} of the {sum(inside)} splats of the four "
          f"units inside the panel take more than one pass, at most {most}", flush=True)
    if inside[0] == 0:
        raise SystemExit("gen: no splat of unit 0 falls inside the panel")

    # Check the margin against the window rules
    if margin > MARGIN_SUPPORTED:
        raise SystemExit(f"gen: margin {margin} is above {MARGIN_SUPPORTED} rows")
    progress = inline.rules_progress(margin, STEP_Y, TARGET_H, TARGET_PANEL_H)
    if progress != (TARGET_H, TARGET_PANEL_H):
        raise SystemExit(f"gen: at a margin of {margin} rows the window rules stop at source row "
                         f"{progress[0]} with {progress[1]} rows retired")
    for delay in (DELAY_MIN, DELAY_MAX):
        slack = inline.render_slack(delay, margin, STEP_Y, TARGET_H, TARGET_PANEL_H, paced=True)
        throttle = inline.throttle_slack(delay, margin, STEP_Y, TARGET_H, TARGET_PANEL_H)
        print(f"gen: target delay {delay}: render slack at the panel rate {slack} lines, throttle slack {throttle} "
              f"rows", flush=True)

    # Find what twice the baseline needs; above the supported margin it is not measured here
    double_margin, double_keystone = double_baseline_keystone()
    print(f"gen: twice the baseline needs a margin of {double_margin} rows at keystone "
          f"{int(TARGET_KEYSTONE)}; {double_keystone} pixels is the largest keystone within "
          f"{MARGIN_SUPPORTED} rows", flush=True)

    program = microcode.load_program(e2e.PROGRAM)
    hexfile.write_words(os.path.join(folder, "program.hex"), program, "microcode image", 64)
    with open(os.path.join(folder, "registers.txt"), "w") as handle:
        handle.write("// shadow register offset and value\n")
        for name, value in dict(words, OUT_DELAY=DELAY_MIN | margin << 16).items():
            handle.write(f"{e2e.register_offset(name):04x} {value:08x}\n")
    with open(os.path.join(folder, "registers_band.txt"), "w") as handle:
        handle.write("// shadow register offset and value of the measured frames\n")
        for name in TARGET_BAND_WORDS:
            handle.write(f"{e2e.register_offset(name):04x} {band[name]:08x}\n")
    meta = dict(view_w=TARGET_W, view_h=TARGET_H, panel_w=TARGET_PANEL_W,
                panel_h=TARGET_PANEL_H, scratch=e2e.SCRATCH, delay=DELAY_MIN,
                delay_second=DELAY_MAX, margin=margin, step_y=STEP_Y,
                line_period=TARGET_LINE_PERIOD, panel_period=TARGET_PANEL_PERIOD,
                blank_lines=TARGET_BLANK_LINES, target_lines=TARGET_LINES,
                dropped_lines=TARGET_DROPPED_LINES, end_lines=TARGET_END_LINES,
                delay_dropped=DELAY_MAX + 1, view_cfg_first=target_words(1)["VIEW_CFG"],
                band_splats=inside[0], band_multi=multi[0], band_splats_all=sum(inside),
                band_multi_all=sum(multi))
    with open(os.path.join(folder, "meta.txt"), "w") as handle:
        for key, value in meta.items():
            handle.write(f"{key} {int(value)}\n")
    print(f"gen: target files written in {time.time() - start:.1f} s", flush=True)


# Stream run at full size and the 1080p60 line timing

STREAM_W = 960
STREAM_LINES = 64


def stream_words(views):
    words = target_words(views)
    cols, rows = TARGET_GRID
    words.update({
        "IN_SIZE": STREAM_W | TARGET_H << 16,
        "IN_FORMAT": 1 << 1,
        "ANA_STEP": e2e.fixed(STREAM_W / 512, 12) | e2e.fixed(TARGET_H / 288, 12) << 16,
        "GRID_STEP": e2e.fixed(STREAM_W / (cols - 1), 8) | e2e.fixed(TARGET_H / (rows - 1), 8) << 16,
        "GRID_RECIP": e2e.fixed((cols - 1) / STREAM_W, 16) | e2e.fixed((rows - 1) / TARGET_H, 16) << 16,
        "PANEL_STEP": e2e.fixed(TARGET_PANEL_W / STREAM_W, 12) | e2e.fixed(TARGET_PANEL_H / TARGET_H, 12) << 16,
    })
    words["SIGMA2_DISP"] = antialias_limit(words)
    return words


def stream_warp():
    """Warp that the known shift implies, each view halfway toward the other in half-width pixels."""
    cols, rows = TARGET_GRID
    shift = clips.Shift(near=36.0, far=12.0, keystone=TARGET_KEYSTONE)
    column, row = np.meshgrid(np.arange(cols), np.arange(rows), indexing="ij")
    x = column * TARGET_W / (cols - 1)
    y = row * TARGET_H / (rows - 1)
    disparity, vertical = shift.fields(x, y, TARGET_W, TARGET_H)
    displacement = np.stack([-disparity / 4, vertical / 2, disparity / 4, -vertical / 2])
    return warp_interp.warp_words(displacement)


def stream_reach(words, problems):
    """Reach of the counted lines and the EWA passes of unit 0's splats in each of them."""
    cfg = warp_interp.WarpConfig.from_registers(dict(words, IN_SIZE=STREAM_W | STREAM_LINES << 16))
    texture = np.zeros((STREAM_LINES, STREAM_W), dtype=np.int64)
    jobs = warp_interp.interpolate(cfg, problems, texture, texture)
    reach = inline.row_reach(jobs, STEP_Y, words["SIGMA2_DISP"], TARGET_PANEL_H)
    ctx = render.RenderContext(TARGET_PANEL_W, TARGET_PANEL_H,
                               render.Lattice.from_word(words["LATTICE"]), words["SIGMA2_DISP"])
    passes = []
    line, start = 0, 0
    stream = jobs[0] + [render.SplatJob(eor=True)]
    for index, job in enumerate(stream):
        if job.eor:
            passes.append(np.bincount(inline.splat_passes(stream[start:index], ctx), minlength=3))
            start = index + 1
            line += 1
    return reach, passes


def stream_deadlines():
    """Solves of the stream that are still running at the next start of frame.

    Frames 0 and 1 are whole and frames 2 and 3 end after their counted lines, and a core reset
    ends frame 3. Each engine factors two problems, and a column takes at least one cycle of the
    scalar product for each of the band's entries, so a solve lasts longer than that bound.
    """
    cols, rows = TARGET_GRID
    solve_min = 2 * cols * rows * (rows + 1)
    frames = [inline.InputFrame(), inline.InputFrame(),
              inline.InputFrame(cut=STREAM_LINES), inline.InputFrame(cut=STREAM_LINES)]
    slot_cycles = [(TARGET_H + TARGET_BLANK_LINES) * TARGET_LINE_PERIOD] * 2
    slot_cycles += [STREAM_LINES * TARGET_LINE_PERIOD] * 2
    deadlines = 0
    for plan, cycles in zip(inline.schedule(frames)[:-1], slot_cycles):
        if plan.solves is not None and cycles < solve_min:
            print(f"gen: stream slot {plan.frame} solves frame {plan.solves} in {cycles} cycles before "
                  f"the next start of frame, under the {solve_min} that the solve takes at least", flush=True)
            deadlines += 1
    return deadlines


def generate_stream_full(folder):
    start = time.time()
    lefts = clips.source_frames(e2e.SOURCE, 4, TARGET_W, TARGET_H, "1920x1080")
    shift = clips.Shift(near=36.0, far=12.0, keystone=TARGET_KEYSTONE)
    for index, left in enumerate(lefts):
        packed = clips.pack_frame(left, target_right(left, shift), half=True).astype(np.int64)
        lines = TARGET_H if index < 2 else STREAM_LINES
        hexfile.write_words(os.path.join(folder, f"in_{index}.hex"), packed[:lines].ravel(),
                            f"stream input frame {index}, {2 * STREAM_W}x{lines}")
        print(f"gen: stream frame {index} written, {lines} lines of {2 * STREAM_W} pixels", flush=True)

    # Reach and wide splats of the counted lines under the warp that the known shift implies
    words = stream_words(9)
    check_antialias(words, "stream")
    reach, passes = stream_reach(words, stream_warp())
    margin = max(reach.above, reach.below + 1)
    wide = [line for line, counts in enumerate(passes) if len(counts) > 2 and counts[2:].sum() > 0]
    print(f"gen: stream rows reached above {reach.above}, below {reach.below}, margin {margin}", flush=True)
    for line in range(0, STREAM_LINES, 8):
        print(f"gen: stream line {line}: splats of unit 0 by passes {passes[line].tolist()}", flush=True)
    print(f"gen: {len(wide)} of the {STREAM_LINES} counted lines have splats of two passes or more "
          f"(lines {wide[:1]} to {wide[-1:]})", flush=True)
    if not wide:
        raise SystemExit("gen: no counted line has a wide splat")
    if margin > MARGIN_SUPPORTED:
        raise SystemExit(f"gen: margin {margin} is above {MARGIN_SUPPORTED} rows")
    for delay in (DELAY_MIN, DELAY_MAX):
        slack = inline.render_slack(delay, margin, STEP_Y, TARGET_H, TARGET_PANEL_H, paced=True)
        print(f"gen: stream delay {delay}: render slack at the panel rate {slack} lines", flush=True)

    deadlines = stream_deadlines()
    print(f"gen: stream solves aborted at their deadline {deadlines}", flush=True)

    program = microcode.load_program(e2e.PROGRAM)
    hexfile.write_words(os.path.join(folder, "program.hex"), program, "microcode image", 64)
    with open(os.path.join(folder, "registers.txt"), "w") as handle:
        handle.write("// shadow register offset and value\n")
        for name, value in dict(words, OUT_DELAY=DELAY_MIN | margin << 16).items():
            handle.write(f"{e2e.register_offset(name):04x} {value:08x}\n")
    cols, rows = TARGET_GRID
    meta = dict(view_w=STREAM_W, view_h=TARGET_H, panel_w=TARGET_PANEL_W, panel_h=TARGET_PANEL_H,
                scratch=e2e.SCRATCH, delay=DELAY_MIN, delay_second=DELAY_MAX, margin=margin,
                step_y=STEP_Y, line_period=TARGET_LINE_PERIOD, panel_period=TARGET_PANEL_PERIOD,
                blank_lines=45, stream_lines=STREAM_LINES, grid_cols=cols, grid_rows=rows,
                wide_lines=len(wide), deadlines=deadlines)
    with open(os.path.join(folder, "meta.txt"), "w") as handle:
        for key, value in meta.items():
            handle.write(f"{key} {int(value)}\n")
    print(f"gen: stream files written in {time.time() - start:.1f} s", flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder")
    parser.add_argument("test", choices=sorted(TESTS) + ["target", "stream_full"])
    parser.add_argument("--cache", help="folder that keeps model renders between tests")
    parser.add_argument("--jobs", type=int, default=min(2, os.cpu_count() or 1))
    args = parser.parse_args()
    os.makedirs(args.folder, exist_ok=True)
    if args.cache:
        os.makedirs(args.cache, exist_ok=True)
    start = time.time()
    if args.test == "target":
        generate_target(args.folder, args.jobs)
        return
    if args.test == "stream_full":
        generate_stream_full(args.folder)
        return
    Generator(args.folder, args.cache, args.jobs).run(args.test)
    print(f"gen: {args.test} written in {time.time() - start:.1f} s", flush=True)


if __name__ == "__main__":
    main()
