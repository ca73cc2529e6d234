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
    print(f"{count} frames, {sum(len(a) for a in addresses)} writes in all")


if __name__ == "__main__":
    main()
