#!/usr/bin/env python3
"""Match streams and expected bin writes for the binner unit test"""

import sys
from dataclasses import replace
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from amv_model import analysis, hexfile  # noqa: E402
from amv_model.analysis import AnalysisConfig, MatchRecord  # noqa: E402

VIEWS = 2


def recip(cells, pixels):
    return min(int(round(cells / pixels * 65536)), 0xFFFF)


def tie_stream(seed, cfg):
    """Bursts of equal confidences into a few vertices, random matches between
    them, and a single marker at the end."""
    rng = np.random.default_rng(seed)
    stream = []
    cell_w = (1 << 18) // cfg.recip_x
    cell_h = (1 << 18) // cfg.recip_y
    for burst in range(6):
        cx = int(rng.integers(0, cfg.grid_cols - 1))
        cy = min(burst * 2, cfg.grid_rows - 2)
        levels = rng.choice([7, 7, 7, 128, 200, 255, 1], size=11)
        for index, confidence in enumerate(levels):
            sx = cx * cell_w + int(rng.integers(1, cell_w - 1))
            sy = cy * cell_h + int(rng.integers(1, cell_h - 1))
            stream.append(MatchRecord(sx, sy, index, burst, int(confidence)))
    stream.extend(record for record in analysis.random_match_stream(seed, cfg, count=300)
                  if not record.mark or record.last)
    return stream


def marker_stream(cfg, rows_per_marker):
    """A frame without correspondences: markers only."""
    cell_h = (1 << 18) // cfg.recip_y
    stream = [MatchRecord(source_y=row * cell_h, mark=True)
              for row in range(rows_per_marker, cfg.grid_rows, rows_per_marker)]
    stream.append(MatchRecord(source_y=cfg.grid_rows * cell_h, mark=True, last=True))
    return stream


def frames():
    stereo = AnalysisConfig(scratch=0x87_6540_0000, bin_set=0)
    left, right = analysis.stereo_pair(3, stereo)
    streams = analysis.match_streams(analysis.feature_stream(left, right, stereo), stereo)
    yield "stereo pair", stereo, streams

    ties = AnalysisConfig(scratch=0x00_0123_4000, bin_set=1)
    yield "equal confidences", ties, (tie_stream(11, ties), tie_stream(12, ties))

    empty = AnalysisConfig(grid_cols=48, grid_rows=27, recip_x=recip(47, 320),
                           recip_y=recip(26, 180), scratch=0xFF_FF00_0000, bin_set=0)
    yield "no correspondences", empty, (marker_stream(empty, 3), marker_stream(empty, 5))

    full = AnalysisConfig(small=False, step_x=15360, step_y=15360, grid_cols=192,
                          grid_rows=108, recip_x=recip(191, 1920), recip_y=recip(107, 1080),
                          scratch=0x02_0000_0000, bin_set=1)
    yield "full grid with drops", full, (
        analysis.random_match_stream(21, full, count=1500, marker_share=0.0),
        analysis.random_match_stream(22, full, count=1500, marker_share=0.6))

    tiny = AnalysisConfig(grid_cols=2, grid_rows=2, recip_x=recip(1, 320), recip_y=recip(1, 180),
                          scratch=0x00_0000_1000, bin_set=0)
    yield "two by two grid", tiny, (
        analysis.random_match_stream(31, tiny, count=40),
        analysis.random_match_stream(32, tiny, count=40))

    yield "stereo pair again", replace(stereo, bin_set=1), streams


def cell_match(cfg, cell, confidence, tag):
    """A match into the cell with the given number, counted along cell rows."""
    column = cell % (cfg.grid_cols - 1)
    row = cell // (cfg.grid_cols - 1)
    cell_w = (1 << 18) // cfg.recip_x
    cell_h = (1 << 18) // cfg.recip_y
    record = MatchRecord(column * cell_w + cell_w // 2, row * cell_h + cell_h // 2,
                         tag & 0x3FFF, (tag >> 14) & 0x3FFF, confidence)
    assert analysis.cell_of(record.source_x, record.source_y, cfg) == (column, row)
    return record


FULL_CELLS = ([100, 50, 80, 50, 120, 60], [10, 20, 30, 40, 5, 15], [7, 7, 7, 7, 7, 8],
              [200, 150, 100, 50, 60, 55], [1, 2, 3, 4, 255, 255])
FULL_GAPS = (0, 1, 2, 3, 5, 8, 12, 16)
PAIR_CONFIDENCES = ((90, 90), (40, 200), (200, 40))
PAIR_DISTANCES = range(1, 21)
QUIET = 24


def idle_stream(cfg):
    """Pairs into one cell at every distance with the stream idle between them, then full
    cells whose fifth and sixth matches arrive back to back. Each record has the idle
    cycles that come before it."""
    stream = []
    gaps = []
    cell = 0
    tag = 1
    for distance in PAIR_DISTANCES:
        for first, second in PAIR_CONFIDENCES:
            stream += [cell_match(cfg, cell, first, tag), cell_match(cfg, cell, second, tag + 1)]
            gaps += [QUIET, distance - 1]
            cell += 1
            tag += 2
    for confidences in FULL_CELLS:
        for gap in FULL_GAPS + (None,):
            for index, confidence in enumerate(confidences):
                stream.append(cell_match(cfg, cell, confidence, tag))
                tag += 1
                if gap is None:
                    gaps.append(QUIET if index in (0, 1, 2, 3) else 0)
                else:
                    gaps.append(QUIET if index == 0 else gap if index == 4 else 0)
            cell += 1
    return stream, gaps


def busy_stream(cfg):
    """Pairs into one cell at every distance with matches into other cells between them,
    alternating cells, and runs into one cell on consecutive cycles, all back to back."""
    stream = []
    cell = 0
    tag = 1 << 20
    spare = 400
    for distance in PAIR_DISTANCES:
        for first, second in PAIR_CONFIDENCES:
            stream.append(cell_match(cfg, cell, first, tag))
            for between in range(distance - 1):
                stream.append(cell_match(cfg, spare + (between % 60), 30 + between, tag + 1 + between))
            stream.append(cell_match(cfg, cell, second, tag + distance))
            cell += 1
            tag += distance + 1
    for round_number in range(6):
        for pair in range(2):
            stream.append(cell_match(cfg, cell + pair, 10 + 40 * round_number + pair, tag))
            tag += 1
    cell += 2
    for confidences in ([9, 8, 7, 6, 5, 4, 3, 2], [2, 3, 4, 5, 6, 7, 8, 9], [50] * 8,
                        [30, 60, 30, 90, 30, 120, 30, 150]):
        for confidence in confidences:
            stream.append(cell_match(cfg, cell, confidence, tag))
            tag += 1
        cell += 1
    return stream, [QUIET] + [0] * (len(stream) - 1)


def hazard_frames():
    cfg = AnalysisConfig(scratch=0x00_4567_8000, bin_set=1)
    last = MatchRecord(source_y=cfg.grid_rows * ((1 << 18) // cfg.recip_y), mark=True, last=True)
    streams = []
    for stream, gaps in (idle_stream(cfg), busy_stream(cfg)):
        streams.append((stream + [last], gaps + [QUIET]))
    yield "matches into one cell at every distance", cfg, streams


def main():
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    records = [[] for _ in range(VIEWS)]
    addresses = [[] for _ in range(VIEWS)]
    words = [[] for _ in range(VIEWS)]
    table = []
    count = 0
    for number, (name, cfg, streams) in enumerate(frames()):
        regs = cfg.registers()
        row = [regs["GRID_SIZE"], regs["GRID_RECIP"], cfg.scratch & 0xFFFFFFFF,
               cfg.scratch >> 32, cfg.bin_set]
        for view in range(VIEWS):
            result = analysis.bin_stream(streams[view], cfg, view)
            row += [len(records[view]), len(streams[view]), len(addresses[view]),
                    len(result.writes), result.matches, result.dropped]
            records[view] += [record.encode() for record in streams[view]]
            addresses[view] += [address for address, _ in result.writes]
            words[view] += [word for _, word in result.writes]
            print(f"frame {number} ({name}) view {view}: {len(streams[view])} records, "
                  f"{result.matches} binned, {result.dropped} dropped, {len(result.writes)} writes")
        table += row
        count += 1
    hazard = []
    gaps = [[0] * len(records[view]) for view in range(VIEWS)]
    for name, cfg, streams in hazard_frames():
        regs = cfg.registers()
        row = [regs["GRID_SIZE"], regs["GRID_RECIP"], cfg.scratch & 0xFFFFFFFF,
               cfg.scratch >> 32, cfg.bin_set]
        for view in range(VIEWS):
            stream, spacing = streams[view]
            result = analysis.bin_stream(stream, cfg, view)
            row += [len(records[view]), len(stream), len(addresses[view]),
                    len(result.writes), result.matches, result.dropped]
            records[view] += [record.encode() for record in stream]
            gaps[view] += spacing
            addresses[view] += [address for address, _ in result.writes]
            words[view] += [word for _, word in result.writes]
            print(f"hazard frame ({name}) view {view}: {len(stream)} records, "
                  f"{result.matches} binned, {result.dropped} dropped, {len(result.writes)} writes")
        hazard += row
    for view in range(VIEWS):
        hexfile.write_words(out / f"matches{view}.hex", records[view],
                            "last mark confidence target_y target_x source_y source_x",
                            analysis.MATCH_REC_W)
        hexfile.write_words(out / f"addresses{view}.hex", addresses[view],
                            "bin write address in issue order", analysis.ADDR_W)
        hexfile.write_words(out / f"writes{view}.hex", words[view],
                            "bin word in issue order", analysis.BIN_W)
    hexfile.write_words(out / "frames.hex", [count] + table,
                        "frames; per frame: grid size, recip, scratch low, high, set; per view: "
                        "first record, records, first write, writes, binned, dropped")
    hexfile.write_words(out / "hazard.hex", [len(hazard) // (5 + 6 * VIEWS)] + hazard,
                        "hazard frames, laid out as in frames.hex")
    for view in range(VIEWS):
        hexfile.write_words(out / f"gaps{view}.hex", gaps[view], "idle cycles before each record")
    print(f"{count} frames, {sum(len(a) for a in addresses)} writes in all")


if __name__ == "__main__":
    main()
