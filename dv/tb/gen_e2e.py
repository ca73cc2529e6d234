#!/usr/bin/env python3
"""End-to-end vectors for the memory-to-memory top-level tests"""

import argparse
import os
import sys
import time
from concurrent.futures import ProcessPoolExecutor
from dataclasses import dataclass

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from amv_model import analysis, assembly, clips, hexfile, ldlt, microcode  # noqa: E402
from amv_model import regs, render, saliency, warp_interp  # noqa: E402
from amv_model import fpformat as fp  # noqa: E402
from amv_model import input as scaler  # noqa: E402

AXI = regs.read_localparams(os.path.join(ROOT, "rtl", "include", "amv_axi.vh"))
PROGRAM = os.path.join(ROOT, "sw", "microcode", "assembly.hex")

SOURCE = "testsrc2"
VIEW_W = 320
VIEW_H = 180
GRID_COLS = 32
GRID_ROWS = 18
PANEL_W = 640
PANEL_H = 360
WARP_ROWS = 112
WARP_FRAC = 12
BEAT_BYTES = 32
BEAT_WORDS = 8

SCRATCH = 0x00_4000_0000
INPUT_BASE = 0x01_0000_0000
OUTPUT_BASE = 0x02_0000_0000
FRAME_SPACING = 0x10_0000
STRIDE_PAD = 128
OUTPUT_STRIDE = 4 * PANEL_W + 256

# Pass limits of the requirements
PIXEL_TOLERANCE = 0.5
VERTEX_SHARE = 0.999
CODE_TOLERANCE = 2
SUBPIXEL_SHARE = 0.99

TESTS = ("e2e_bins", "e2e_warp", "e2e_nomatch", "e2e_frames", "e2e_axi_error", "e2e_baseline2")


def fixed(value, frac):
    return int(round(value * (1 << frac)))


def register_offset(name):
    if name.startswith("VIEW_K"):
        return regs.PARAMS["AMV_REG_VIEW_K0"] + 4 * int(name[len("VIEW_K"):])
    return regs.PARAMS["AMV_REG_" + name]


def register_words(top_bottom=False, baseline=1.0, first=0.0, last=1.0):
    """Shadow register values by name: 320x180 views, 32x18 grid, 640x360 panel, nine views."""
    weights = microcode.FrameRegisters()
    words = {
        "IN_SIZE": VIEW_W | VIEW_H << 16,
        "IN_FORMAT": int(top_bottom) | 1 << 2,
        "ANA_STEP": 5120 | 5120 << 16,
        "GRID_SIZE": GRID_COLS | GRID_ROWS << 16,
        "GRID_STEP": fixed(VIEW_W / (GRID_COLS - 1), 8) | fixed(VIEW_H / (GRID_ROWS - 1), 8) << 16,
        "GRID_RECIP": fixed((GRID_COLS - 1) / VIEW_W, 16) | fixed((GRID_ROWS - 1) / VIEW_H, 16) << 16,
        "FEAT_CFG": 20 | 6 << 16,
        "MATCH_CFG": 64 | 3 << 16 | 2 << 24,
        "MATCH_RANGE": (-8 & 0x3FF) | 32 << 16,
        "LAMBDA_T": weights.lambda_t,
        "LAMBDA_PT": weights.lambda_pt,
        "LAMBDA_SAL": weights.lambda_sal,
        "LAMBDA_EDGE": weights.lambda_edge,
        "ANCHOR": weights.anchor,
        "SCENE_CUT": 0x0800,
        "VIEW_CFG": 9 | fixed(baseline, 12) << 16,
        "PANEL_SIZE": PANEL_W | PANEL_H << 16,
        "PANEL_STEP": 0x2000 | 0x2000 << 16,
        "LATTICE": 1 | 3 << 4 | 2 << 8 | 9 << 12,
        "SIGMA2_DISP": 351,
        "OUT_DELAY": 12 | 20 << 16,
        "ZERO_CODE": 0x200,
    }
    for view in range(9):
        position = first + (last - first) * view / 8
        words[f"VIEW_K{view}"] = (fixed(position, 12) & 0xFFFF) | int(position > 0.5) << 16
    return words


def input_config(words, address, stride):
    return scaler.InputConfig.from_registers(dict(
        words, DESC_IN_LO=address & 0xFFFF_FFFF, DESC_IN_HI=address >> 32,
        DESC_IN_STRIDE=stride))


@dataclass
class Frame:
    """One input frame and everything the model says about it."""

    index: int
    left: np.ndarray
    right: np.ndarray
    top_bottom: bool
    address: int
    stride: int
    thumbs: list = None
    rgb8: tuple = None
    luma8: tuple = None
    bins: tuple = None
    matches: int = 0
    dropped: int = 0
    cut: bool = False
    bin_set: int = 0
    truncated: bool = False


def clip_views(count, blank=()):
    """Left and right views of the clip as 32-bit pixels [row, column]."""
    lefts = clips.source_frames(SOURCE, count)
    views = []
    for index, left in enumerate(lefts):
        if index in blank:
            left = np.full_like(left, 128)
        packed = clips.pack_frame(left, clips.right_view(left, clips.Shift())).astype(np.int64)
        views.append((packed[:, :VIEW_W], packed[:, VIEW_W:]))
    return views


def make_frame(index, views, top_bottom):
    stride = 4 * VIEW_W * (1 if top_bottom else 2) + STRIDE_PAD
    return Frame(index, views[0], views[1], top_bottom, INPUT_BASE + index * FRAME_SPACING, stride)


def analyse(frame, words, bin_set):
    """Analysis image, thumbnail, matches and bins of one frame."""
    cfg = input_config(dict(words, IN_FORMAT=int(frame.top_bottom) | 1 << 2), frame.address,
                       frame.stride)
    left10 = clips.unpack_frame(frame.left)
    right10 = clips.unpack_frame(frame.right)
    (left_rgb, left_luma), (right_rgb, right_luma) = scaler.analysis_image(left10, right10, cfg)
    frame.rgb8 = (left_rgb, right_rgb)
    frame.luma8 = (left_luma, right_luma)
    frame.thumbs = [record.luma for record in scaler.thumbnail(left_luma, cfg)]
    ana_cfg = analysis.AnalysisConfig.from_registers(words, scratch=SCRATCH, bin_set=bin_set)
    _, streams, bins = analysis.analyse_frame(left_luma, right_luma, ana_cfg)
    frame.bins = (bins[0].words, bins[1].words)
    frame.matches = sum(1 for record in streams[0] if not record.mark)
    frame.dropped = bins[0].dropped + bins[1].dropped
    frame.bin_set = bin_set


class SceneCut:
    """Mean absolute thumbnail difference against the previous analysed frame"""

    def __init__(self):
        self.stored = None

    def check(self, thumbs, threshold):
        previous, self.stored = self.stored, list(thumbs)
        if previous is None or len(previous) != len(thumbs):
            return False
        total = 256 * sum(abs(a - b) for a, b in zip(thumbs, previous))
        return total > threshold * len(thumbs)


def map_samples(frame, words, with_maps):
    """Saliency and edge samples per view and vertex, from the bit-accurate saliency model.

    Zero samples give the saliency, edge and data terms zero weight, so every warp is zero.
    """
    vertices = GRID_COLS * GRID_ROWS
    if not with_maps:
        return [(np.zeros(vertices, dtype=np.int64), np.zeros(vertices, dtype=np.int64))] * 2
    cfg = saliency.SaliencyConfig.from_registers(words)
    out = []
    for view in range(2):
        result = saliency.view_fixed(frame.rgb8[view], frame.luma8[view], cfg)
        out.append((result.map_saliency.reshape(-1), result.map_edge.reshape(-1)))
    return out


@dataclass
class Solve:
    words: list
    reference: list
    failed: bool
    slot: int


def solve(frame, words, previous, slot, with_maps):
    """Feeder words, assembly program, LDLT and backward substitution of one frame."""
    weights = microcode.FrameRegisters(
        lambda_t=words["LAMBDA_T"], lambda_pt=words["LAMBDA_PT"],
        lambda_sal=words["LAMBDA_SAL"], lambda_edge=words["LAMBDA_EDGE"],
        anchor=words["ANCHOR"], grid_recip=words["GRID_RECIP"])
    program = microcode.load_program(PROGRAM)
    maps = map_samples(frame, words, with_maps)
    out_words, reference, failed = [], [], False
    for problem in range(4):
        view = problem // 2
        data = assembly.AssemblyInput(
            grid_w=GRID_COLS, grid_h=GRID_ROWS, grid_recip=words["GRID_RECIP"],
            bins=frame.bins[view], saliency=maps[view][0], edge=maps[view][1],
            previous_words=None if previous is None else np.array(previous.words[problem]),
            scene_cut=frame.cut)
        result = microcode.run_problem(data, weights, problem, program=program)
        system = ldlt.from_grid(result.records, GRID_ROWS)
        x, _, solve_failed = ldlt.solve(system)
        failed |= solve_failed or result.overflow
        out_words.append([fp.to_fixed(word, WARP_FRAC, 32)[0] for word in x])
        reference.append(ldlt.reference_solve(system))
    return Solve(out_words, reference, failed, slot)


def share_report(result):
    shares = []
    for problem in range(4):
        words = [fp.from_fixed(fp.signed(w, 32), WARP_FRAC)[0] for w in result.words[problem]]
        comparison = ldlt.compare(words, result.reference[problem], GRID_ROWS, PIXEL_TOLERANCE)
        shares.append(f"{comparison.share * 100:.2f}%")
    return " ".join(shares)


def render_frame(frame, words, result):
    """Bit-accurate panel codes, emitted weight and the float64 EWA codes of one frame."""
    cfg = warp_interp.WarpConfig.from_registers(words, scratch=SCRATCH, slot=result.slot)
    valid = not result.failed
    problems = np.array(result.words, dtype=np.int64).reshape(4, GRID_COLS, GRID_ROWS)
    jobs = warp_interp.interpolate(cfg, problems if valid else None, frame.left, frame.right,
                                   valid=valid)
    lattice = render.Lattice.from_word(words["LATTICE"])
    ctx = render.RenderContext(PANEL_W, PANEL_H, lattice, words["SIGMA2_DISP"], words["ZERO_CODE"])
    weight, value, emitted = render.render_fixed([job for unit in jobs for job in unit], ctx)
    codes = render.normalize_fixed(weight, value, words["ZERO_CODE"])

    # Float64 EWA of the same warp words
    if valid:
        displacement = np.vectorize(warp_interp.clamp_word)(problems).astype(float) / 4096.0
    else:
        displacement = np.zeros(problems.shape)
    splats = warp_interp.float_splats(cfg, displacement, frame.left, frame.right)
    float_weight, float_value = render.render_float(splats, PANEL_W, PANEL_H, lattice,
                                                    words["SIGMA2_DISP"] / 256.0)
    float_codes = render.normalize_float(float_weight, float_value, words["ZERO_CODE"])
    share = render.compare_frames(codes, float_codes, CODE_TOLERANCE).share
    return codes, float_codes, emitted, share


def pixel_words(codes):
    codes = np.asarray(codes, dtype=np.int64).reshape(PANEL_H, PANEL_W, 3)
    return (codes[..., 0] << 20 | codes[..., 1] << 10 | codes[..., 2]).ravel()


class Vectors:
    """Files of one test folder"""

    def __init__(self, folder, words):
        self.folder = folder
        self.words = words
        self.meta = {}
        self.dram = {}
        self.slots = []
        self.rng = np.random.default_rng(7)

    def path(self, name):
        return os.path.join(self.folder, name)

    def noise(self, base, beats):
        for beat in range(beats):
            self.dram[base + BEAT_BYTES * beat] = int.from_bytes(self.rng.bytes(BEAT_BYTES), "little")

    def preload_scratch(self):
        """Noise in every bin set and warp slot, so that a missing write shows."""
        vertices = GRID_COLS * GRID_ROWS
        for block in range(4):
            self.noise(SCRATCH + AXI["AMV_SCR_BIN_BLOCK"] * block, vertices)
        for slot in range(3):
            for problem in range(4):
                self.noise(self.warp_base(slot, problem), GRID_COLS * WARP_ROWS // BEAT_WORDS)

    @staticmethod
    def warp_base(slot, problem):
        return (SCRATCH + AXI["AMV_SCR_WARP"] + AXI["AMV_SCR_WARP_SLOT"] * slot
                + AXI["AMV_SCR_WARP_PROBLEM"] * problem)

    def add_frame(self, frame):
        cfg = input_config(dict(self.words, IN_FORMAT=int(frame.top_bottom) | 1 << 2),
                           frame.address, frame.stride)
        self.dram.update(scaler.frame_memory(frame.left, frame.right, cfg))

    def add_slot(self, frame=None, out_index=None):
        """Queue a descriptor: a frame, or a flush when frame is None."""
        slot = len(self.slots)
        out = OUTPUT_BASE + FRAME_SPACING * (slot if out_index is None else out_index)
        if frame is None:
            record = (1, 0, 0, out, OUTPUT_STRIDE, self.words["IN_FORMAT"] & 1)
        else:
            record = (0, frame.address, frame.stride, out, OUTPUT_STRIDE, int(frame.top_bottom))
        self.slots.append(record)

    def bins(self, name, frame):
        for view in range(2):
            hexfile.write_words(self.path(f"bins_{name}_v{view}.hex"), frame.bins[view],
                                f"frame {frame.index} view {view}, bin word per vertex c h + r", 256)
        self.meta[f"bins_{name}_set"] = frame.bin_set
        self.meta[f"bins_{name}_matches"] = frame.matches

    def warp(self, name, result):
        """Slot contents after the solve: warp rows, then the noise left in the padding rows."""
        values = []
        for problem in range(4):
            base = self.warp_base(result.slot, problem)
            for column in range(GRID_COLS):
                for row in range(WARP_ROWS):
                    if row < GRID_ROWS:
                        values.append(result.words[problem][column * GRID_ROWS + row])
                    else:
                        address = base + 4 * (WARP_ROWS * column + row)
                        beat = self.dram[address & ~(BEAT_BYTES - 1)]
                        values.append(beat >> (32 * ((address >> 2) % BEAT_WORDS)) & 0xFFFF_FFFF)
        hexfile.write_words(self.path(f"warp_{name}.hex"), values,
                            f"warp slot {result.slot}: problems 0 to 3, 112 words a column")
        reference = [fixed(value, WARP_FRAC) & 0xFFFF_FFFF
                     for problem in range(4) for value in result.reference[problem]]
        hexfile.write_words(self.path(f"ref_{name}.hex"), reference,
                            "float64 solve of the same system per problem and vertex, s19.12")
        self.meta[f"warp_{name}_slot"] = result.slot
        self.meta[f"warp_{name}_failed"] = int(result.failed)

    def output(self, name, rendered, slot):
        codes, float_codes, emitted, share = rendered
        hexfile.write_words(self.path(f"out_{name}.hex"), pixel_words(codes),
                            "bit-accurate panel frame, row by row")
        hexfile.write_words(self.path(f"float_{name}.hex"), pixel_words(float_codes),
                            "float64 EWA panel frame, row by row")
        self.meta[f"out_{name}_address"] = self.slots[slot][3]
        self.meta[f"out_{name}_emitted"] = emitted
        return share

    def write(self, test):
        program = microcode.load_program(PROGRAM)
        hexfile.write_words(self.path("program.hex"), program, "microcode image", 64)
        with open(self.path("registers.txt"), "w") as handle:
            handle.write("// shadow register offset and value\n")
            for name, value in self.words.items():
                handle.write(f"{register_offset(name):04x} {value:08x}\n")
        with open(self.path("slots.txt"), "w") as handle:
            handle.write("// flush, input address, input stride, output address, output stride, "
                         "top/bottom\n")
            for record in self.slots:
                handle.write("%x %010x %x %010x %x %x\n" % record)
        with open(self.path("dram.txt"), "w") as handle:
            handle.write("// address and 256-bit beat\n")
            for address in sorted(self.dram):
                handle.write(f"{address:010x} {self.dram[address]:064x}\n")
        self.meta.update(test=TESTS.index(test), scratch=SCRATCH, slots=len(self.slots),
                         grid_cols=GRID_COLS, grid_rows=GRID_ROWS, panel_w=PANEL_W,
                         panel_h=PANEL_H, output_stride=OUTPUT_STRIDE)
        with open(self.path("meta.txt"), "w") as handle:
            for key, value in self.meta.items():
                handle.write(f"{key} {int(value)}\n")


def log_frame(frame):
    print(f"gen: frame {frame.index} {'top/bottom' if frame.top_bottom else 'side-by-side'}: "
          f"{frame.matches} matches, {frame.dropped} dropped, bin set {frame.bin_set}, "
          f"scene cut {int(frame.cut)}", flush=True)


def log_solve(frame, result, with_maps):
    note = "" if with_maps else ", zero map samples"
    print(f"gen: solve of frame {frame.index} into warp slot {result.slot}: failed "
          f"{int(result.failed)}, within {PIXEL_TOLERANCE} pixel of float64 "
          f"{share_report(result)}{note}", flush=True)


def run_frames(vectors, frames, words, solves_into, with_maps):
    """Analyse frames in slot order and solve each into its warp slot."""
    cut = SceneCut()
    results = []
    previous = None
    for index, frame in enumerate(frames):
        analyse(frame, words, index % 2)
        frame.cut = cut.check(frame.thumbs, words["SCENE_CUT"])
        vectors.add_frame(frame)
        log_frame(frame)
        if index < len(solves_into):
            result = solve(frame, words, previous, solves_into[index], with_maps)
            log_solve(frame, result, with_maps)
            if not result.failed:
                previous = result
            results.append(result)
    return results


def gen_bins(vectors, words, with_maps):
    views = clip_views(2)
    frames = [make_frame(0, views[0], False), make_frame(1, views[1], True)]
    run_frames(vectors, frames, words, [], with_maps)
    for frame in frames:
        vectors.add_slot(frame)
        vectors.bins(f"f{frame.index}", frame)
    vectors.meta["cuts"] = sum(frame.cut for frame in frames)


def gen_warp(vectors, words, with_maps):
    views = clip_views(3)
    frames = [make_frame(index, views[index], False) for index in range(3)]

    # Frame 0 takes slot 0, and frame 1 the lowest slot that is neither newest nor rendered
    results = run_frames(vectors, frames, words, [0, 1], with_maps)
    for frame in frames:
        vectors.add_slot(frame)
    for frame in frames[:2]:
        vectors.bins(f"f{frame.index}", frame)
    for index, result in enumerate(results):
        vectors.warp(f"f{index}", result)
    vectors.meta["cuts"] = sum(frame.cut for frame in frames)


def gen_nomatch(vectors, words, with_maps):
    views = clip_views(2, blank=(1,))
    frames = [make_frame(index, views[index], False) for index in range(2)]
    results = run_frames(vectors, frames, words, [0, 1], with_maps)
    vectors.add_slot(frames[0])
    vectors.add_slot(frames[1])
    vectors.add_slot(None)
    for frame in frames:
        vectors.bins(f"f{frame.index}", frame)
    for index, result in enumerate(results):
        vectors.warp(f"f{index}", result)
    vectors.meta["cuts"] = sum(frame.cut for frame in frames)


def gen_frames(vectors, words, with_maps, jobs):
    views = clip_views(2)
    frames = [make_frame(index, views[index], False) for index in range(2)]
    results = run_frames(vectors, frames, words, [0, 1], with_maps)
    for frame in frames:
        vectors.add_slot(frame)
    vectors.add_slot(None)
    vectors.add_slot(None)
    for frame in frames:
        vectors.bins(f"f{frame.index}", frame)
    for index, result in enumerate(results):
        vectors.warp(f"f{index}", result)

    # Frame n leaves in slot n + 2, at its own descriptor's output address
    with ProcessPoolExecutor(max_workers=jobs) as pool:
        rendered = list(pool.map(render_frame, frames, [words] * 2, results))
    for frame, output in zip(frames, rendered):
        share = vectors.output(f"f{frame.index}", output, frame.index)
        print(f"gen: render of frame {frame.index}: emitted weight {output[2]}, model within "
              f"{CODE_TOLERANCE} codes of float64 {share * 100:.3f}%", flush=True)
    vectors.meta["cuts"] = sum(frame.cut for frame in frames)


def gen_baseline2(vectors, words, with_maps):
    views = clip_views(1)
    frame = make_frame(0, views[0], False)
    results = run_frames(vectors, [frame], words, [0], with_maps)

    # Two flushes: the first solves frame 0, the second renders it
    vectors.add_slot(frame)
    vectors.add_slot(None)
    vectors.add_slot(None)
    vectors.bins("f0", frame)
    vectors.warp("f0", results[0])
    output = render_frame(frame, words, results[0])
    share = vectors.output("f0", output, 0)
    print(f"gen: render of frame 0 at baseline scale {words['VIEW_CFG'] >> 16} (u4.12): emitted "
          f"weight {output[2]}, model within {CODE_TOLERANCE} codes of float64 {share * 100:.3f}%",
          flush=True)
    vectors.meta["cuts"] = int(frame.cut)


def gen_axi_error(vectors, words, with_maps):
    views = clip_views(2)

    # Part one: frame 0, then a flush whose solve meets an error response
    first = make_frame(0, views[0], False)
    run_frames(vectors, [first], words, [], with_maps)
    vectors.add_slot(first)
    vectors.add_slot(None)

    # Part two, after a core reset: frame 0 truncated by a read error, then frame 1
    # in the same bin set, because a truncated frame is never solved
    second = make_frame(1, views[1], False)
    analyse(second, words, 0)
    vectors.add_frame(second)
    log_frame(second)
    vectors.add_slot(first)
    vectors.add_slot(second)
    vectors.bins("f1", second)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder")
    parser.add_argument("test", choices=TESTS)
    parser.add_argument("--zero-maps", action="store_true",
                        help="solve with zero map samples, as a core without map writes does")
    parser.add_argument("--jobs", type=int, default=min(2, os.cpu_count() or 1))
    args = parser.parse_args()
    os.makedirs(args.folder, exist_ok=True)
    start = time.time()

    # Twice the baseline, with views from half a baseline left of the left camera to half
    # a baseline right of the right camera
    if args.test == "e2e_baseline2":
        words = register_words(baseline=2.0, first=-0.5, last=1.5)
    else:
        words = register_words()
    vectors = Vectors(args.folder, words)
    vectors.preload_scratch()
    print(f"gen: {args.test} from {SOURCE}, {VIEW_W}x{VIEW_H} views, {GRID_COLS}x{GRID_ROWS} grid, "
          f"{PANEL_W}x{PANEL_H} panel, maps {'zero' if args.zero_maps else 'from the model'}", flush=True)
    if args.test == "e2e_bins":
        gen_bins(vectors, words, not args.zero_maps)
    elif args.test == "e2e_warp":
        gen_warp(vectors, words, not args.zero_maps)
    elif args.test == "e2e_nomatch":
        gen_nomatch(vectors, words, not args.zero_maps)
    elif args.test == "e2e_frames":
        gen_frames(vectors, words, not args.zero_maps, args.jobs)
    elif args.test == "e2e_baseline2":
        gen_baseline2(vectors, words, not args.zero_maps)
    else:
        gen_axi_error(vectors, words, not args.zero_maps)
    vectors.write(args.test)
    print(f"gen: {len(vectors.slots)} descriptors, {len(vectors.dram)} beats preloaded, "
          f"{time.time() - start:.1f} s", flush=True)


if __name__ == "__main__":
    main()
