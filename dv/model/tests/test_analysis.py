"""Analysis path checks"""

import numpy as np
import pytest

from amv_model import analysis, assembly, hexfile

CFG = analysis.AnalysisConfig()


def slow_score(luma, x, y):
    """Corner score of one pixel, term by term."""
    image = [[int(v) for v in row] for row in luma]
    sxx = syy = sxy = 0
    for v in range(y - 1, y + 2):
        for u in range(x - 1, x + 2):
            gx = image[v][u + 1] - image[v][u - 1]
            gy = image[v + 1][u] - image[v - 1][u]
            sxx += gx * gx
            syy += gy * gy
            sxy += gx * gy
    a, b, c = sxx >> 4, syy >> 4, sxy >> 4
    response = a * b - c * c - ((a + b) ** 2 >> 4)
    return 0 if response <= 0 else min(response >> 10, 65535)


def slow_descriptor(luma, x, y):
    walsh = [[1, 1, 1, 1], [1, 1, -1, -1], [1, -1, -1, 1], [1, -1, 1, -1]]
    word = 0
    for j in range(4):
        for i in range(4):
            for u in range(4):
                for v in range(4):
                    total = 0
                    for r in range(4):
                        for c in range(4):
                            total += (walsh[u][r] * walsh[v][c]
                                      * int(luma[y - 8 + 4 * j + r,
                                                 x - 8 + 4 * i + c]))
                    if total > 0:
                        word |= 1 << (16 * (4 * j + i) + 4 * u + v)
    return word


def feature(x, y, desc, view=0, score=100):
    return analysis.Feature(x=x, y=y, score=score, descriptor=desc, view=view)


def marker(t, view, last=False):
    return analysis.Feature(y=16 * t, view=view, mark=True, last=last)


def test_corner_score_matches_the_formula():
    print("corner score against the term-by-term formula")
    rng = np.random.default_rng(5)
    luma = analysis.textured_view(rng, 64, 48, blobs=30)
    scores = analysis.corner_scores(luma)
    assert scores.max() > 0
    for y in range(48):
        for x in range(64):
            interior = 8 <= x <= 55 and 8 <= y <= 39
            expected = slow_score(luma, x, y) if interior else 0
            assert scores[y, x] == expected, (x, y)


def test_corner_score_saturates_and_floors():
    print("checkerboard saturates, negative Sxy floors")
    ys, xs = np.mgrid[0:32, 0:32]
    board = np.where((xs + ys) % 2, 255, 0)
    assert analysis.corner_scores(board)[16, 16] == slow_score(board, 16, 16)
    diagonal = np.clip((xs - ys) * 40 + 128, 0, 255)
    scores = analysis.corner_scores(diagonal)
    assert all(scores[y, x] == slow_score(diagonal, x, y)
               for y in range(8, 24) for x in range(8, 24))


def test_suppression_keeps_the_first_of_equal_maxima():
    scores = np.zeros((20, 20), dtype=np.int64)
    scores[10, 10] = scores[10, 11] = 50
    scores[5, 5] = scores[6, 6] = 70
    scores[14, 14] = 30
    mask = analysis.candidates(scores, 29)
    assert {tuple(p) for p in np.argwhere(mask)} == {(10, 10), (5, 5),
                                                     (14, 14)}
    assert not analysis.candidates(scores, 30)[14, 14]


def test_no_adjacent_candidates_on_texture():
    left, _ = analysis.stereo_pair(2, CFG)
    mask = analysis.candidates(analysis.corner_scores(left), CFG.threshold)
    assert mask.any()
    assert not (mask[:, 1:] & mask[:, :-1]).any()


def test_tile_cap_ranks_by_score_then_scan_order():
    scores = np.zeros((32, 32), dtype=np.int64)
    points = {(3, 9): 80, (9, 3): 80, (12, 12): 90, (1, 1): 10, (5, 14): 80}
    for (x, y), value in points.items():
        scores[y, x] = value
    rows = analysis.tile_features(scores, scores > 0, 3)
    assert rows[0] == [(12, 12, 90), (9, 3, 80), (3, 9, 80)]
    assert analysis.tile_features(scores, scores > 0, 0)[0] == []
    assert len(analysis.tile_features(scores, scores > 0, 15)[0]) == 5


def test_descriptor_matches_the_kernels():
    print("descriptor against the kernel sums")
    rng = np.random.default_rng(9)
    luma = rng.integers(0, 256, (40, 40))
    for x, y in ((8, 8), (20, 17), (31, 31)):
        assert analysis.descriptor(luma, x, y) == slow_descriptor(luma, x, y)


def test_descriptor_of_flat_patches():
    flat = np.full((32, 32), 77)
    word = analysis.descriptor(flat, 16, 16)
    assert word == sum(1 << (16 * cell) for cell in range(16))
    assert analysis.descriptor(np.zeros((32, 32)), 16, 16) == 0


def test_feature_record_round_trip():
    record = analysis.Feature(x=503, y=279, score=65535,
                              descriptor=(1 << 256) - 3, view=1, mark=True,
                              last=True)
    word = record.encode()
    assert word >> analysis.FEAT_W == 0
    assert analysis.Feature.decode(word) == record


def test_feature_stream_order():
    left, right = analysis.stereo_pair(4, CFG)
    records = analysis.feature_stream(left, right, CFG)
    tile_rows = CFG.size[1] // 16
    markers = [record for record in records if record.mark]
    assert [(m.y, m.view) for m in markers] == [
        (16 * t, v) for t in range(tile_rows) for v in (0, 1)]
    assert [m.last for m in markers] == [False] * (2 * tile_rows - 1) + [True]

    # Check rows, tiles and ranks between markers
    view, row, previous = 0, 0, None
    for record in records:
        if record.mark:
            view, previous = 1 - view, None
            row += view == 0
            continue
        assert record.view == view and record.y >> 4 == row
        assert 1 <= record.score and record.score > CFG.threshold
        key = (record.x >> 4, -record.score, record.y, record.x)
        assert previous is None or key > previous
        previous = key


def test_blank_frame_has_only_markers():
    blank = np.full(CFG.size[::-1], 128)
    records = analysis.feature_stream(blank, blank, CFG)
    assert len(records) == CFG.size[1] // 8
    assert all(record.mark for record in records)


def test_view_coordinates():
    assert analysis.view_coord(0, 4096) == 0
    assert analysis.view_coord(10, 4096) == 40
    assert analysis.view_coord(10, 5120) == 50
    assert analysis.view_coord(511, 15360) == 7670
    assert analysis.view_coord(511, 65535) == 16383
    values = [analysis.view_coord(x, 5120) for x in range(512)]
    assert values == sorted(values)


def test_matcher_rules():
    cfg = analysis.AnalysisConfig(match_threshold=20, tolerance=3,
                                  conf_shift=2, disp_min=-4, disp_max=20)
    base = (1 << 200) - 1
    records = [
        feature(40, 20, base), feature(50, 22, base ^ 0xF),
        feature(100, 30, base), marker(0, 0),
        feature(30, 18, base ^ 0x3, 1), feature(35, 23, base ^ 0xC0, 1),
        feature(38, 21, base ^ 0xFF_0000, 1), marker(0, 1),
        feature(70, 31, base, 1), feature(95, 28, base, 1),
        marker(1, 0), marker(1, 1, last=True)]
    rows = analysis.match_features(records, cfg)
    assert [len(row) for row in rows] == [3, 0]

    # Check that of two equal best distances the first wins
    first = rows[0][0]
    assert (first.right.x, first.right.y) == (30, 18)
    assert (first.best, first.second, first.confidence) == (2, 2, 1)

    # Check the shifted confidence of a clear winner
    second = rows[0][1]
    assert (second.right.x, second.best, second.second) == (35, 6, 12)
    assert second.confidence == 25

    # Check a lone candidate from the next tile row
    third = rows[0][2]
    assert (third.right.x, third.best, third.second) == (95, 0, 256)
    assert third.confidence == 255


def test_matcher_threshold_and_tolerance():
    base = (1 << 256) - 1
    records = [feature(40, 20, base), marker(0, 0),
               feature(40, 24, base, 1), feature(40, 17, base ^ 0x1F, 1),
               marker(0, 1, last=False), marker(1, 0),
               marker(1, 1, last=True)]
    loose = analysis.AnalysisConfig(match_threshold=5, tolerance=3,
                                    disp_min=0, disp_max=0)
    tight = analysis.AnalysisConfig(match_threshold=4, tolerance=3,
                                    disp_min=0, disp_max=0)
    assert analysis.match_features(records, loose)[0][0].best == 5
    assert analysis.match_features(records, tight)[0] == []
    wide = analysis.AnalysisConfig(match_threshold=5, tolerance=31,
                                   disp_min=0, disp_max=0)
    assert wide.match_tolerance == 16
    assert analysis.match_features(records, wide)[0][0].best == 0


def test_matches_follow_the_known_shift():
    print("stereo pair with disparity 6 and vertical shift 1")
    left, right = analysis.stereo_pair(7, CFG, disparity=6, vertical=1)
    records = analysis.feature_stream(left, right, CFG)
    left_stream, right_stream = analysis.match_streams(records, CFG)
    matches = [r for r in left_stream if not r.mark]
    assert len(matches) > 50
    good = sum(1 for r in matches
               if (r.source_x - r.target_x, r.target_y - r.source_y)
               == (30, 5))
    assert good >= 0.95 * len(matches)
    for a, b in zip(left_stream, right_stream):
        assert (a.mark, a.last, a.confidence) == (b.mark, b.last,
                                                  b.confidence)
        if not a.mark:
            assert (a.source_x, a.source_y) == (b.target_x, b.target_y)
            assert 1 <= a.confidence <= 255


@pytest.mark.parametrize("view", [0, 1])
def test_marker_bounds_hold(view):
    left, right = analysis.stereo_pair(8, CFG, disparity=3, vertical=-2)
    records = analysis.feature_stream(left, right, CFG)
    stream = analysis.match_streams(records, CFG)[view]
    bound = 0
    for record in stream:
        if record.mark:
            bound = record.source_y
        else:
            assert record.source_y >= bound
    assert stream[-1].mark and stream[-1].last


def test_match_record_round_trip():
    record = analysis.MatchRecord(16383, 1, 2, 16000, 255, True, True)
    word = record.encode()
    assert word >> analysis.MATCH_REC_W == 0
    assert analysis.MatchRecord.decode(word) == record


def test_bin_ranking():
    def rec(confidence, tag):
        return analysis.MatchRecord(source_x=tag, confidence=confidence)
    entries = []
    for confidence, tag in ((5, 1), (9, 2), (5, 3), (5, 4), (5, 5), (6, 6),
                            (5, 7), (9, 8)):
        entries = analysis.bin_insert(entries, rec(confidence, tag))
    assert [(e.confidence, e.source_x) for e in entries] == [
        (9, 2), (9, 8), (6, 6), (5, 1)]
    word = analysis.bin_word(entries)
    decoded = assembly.decode_bin(word)
    assert [m.confidence for m in decoded] == [9, 9, 6, 5]


def test_every_vertex_written_once_in_row_order():
    cfg = analysis.AnalysisConfig(grid_rows=40, scratch=0x12_3400_0000,
                                  bin_set=1)
    stream = analysis.random_match_stream(3, cfg, marker_share=0.3)
    result = analysis.bin_stream(stream, cfg, 1)
    vertices = cfg.grid_cols * cfg.grid_rows
    base = cfg.scratch + 0xA_2000 * 3
    addresses = [address for address, _ in result.writes]
    assert sorted(addresses) == [base + 32 * n for n in range(vertices)]
    order = [((a - base) // 32 % cfg.grid_rows, (a - base) // 32
              // cfg.grid_rows) for a in addresses]
    assert order == sorted(order)
    assert result.dropped == 0
    assert any(word >> 192 for word in result.words)

    # Check each bin against a direct sort of its stream matches
    direct = {}
    for record in stream:
        if not record.mark:
            column, row = analysis.cell_of(record.source_x, record.source_y,
                                           cfg)
            direct.setdefault(column * cfg.grid_rows + row, []).append(record)
    for vertex, word in enumerate(result.words):
        # The online rule keeps the top four by confidence, then arrival
        held = sorted(direct.get(vertex, []), key=lambda r: -r.confidence)
        held = held[:4]
        assert word == analysis.bin_word(held), vertex
        column, row = divmod(vertex, cfg.grid_rows)
        if row == cfg.grid_rows - 1 or column == cfg.grid_cols - 1:
            assert word == 0


def test_far_matches_are_dropped():
    cfg = analysis.AnalysisConfig(grid_rows=40)
    stream = analysis.random_match_stream(4, cfg, marker_share=0.0)
    result = analysis.bin_stream(stream, cfg, 0)
    assert result.dropped > 0
    assert all(analysis.cell_of(r.source_x, r.source_y, cfg)[1] >= 16
               for r in result.drops)
    assert result.matches + result.dropped == sum(1 for r in stream
                                                  if not r.mark)


def test_frame_without_correspondences():
    print("blank frame: markers only and every bin empty")
    blank = np.full(CFG.size[::-1], 128)
    features, streams, bins = analysis.analyse_frame(blank, blank, CFG)
    for stream in streams:
        assert all(record.mark for record in stream)
        assert len(stream) == CFG.size[1] // 16
    vertices = CFG.grid_cols * CFG.grid_rows
    for view, result in enumerate(bins):
        assert len(result.writes) == vertices
        assert all(word == 0 for _, word in result.writes)
        assert result.words == [0] * vertices
        assert result.writes[0][0] == analysis.bin_base(CFG, view)


def test_register_round_trip():
    cfg = analysis.AnalysisConfig(small=False, threshold=1234, cap=7,
                                  match_threshold=256, tolerance=16,
                                  conf_shift=15, disp_min=-512,
                                  disp_max=511, step_x=15360,
                                  step_y=15360, grid_cols=192,
                                  grid_rows=108, recip_x=3640, recip_y=6553)
    assert analysis.AnalysisConfig.from_registers(cfg.registers()) == cfg


def test_vector_files(build_dir):
    print(f"writing vector files under {build_dir}")
    records = analysis.write_feature_files(build_dir / "features", 1)
    _, words = hexfile.read_words(build_dir / "features" / "features.hex")
    assert words == [record.encode() for record in records]
    _, pixels = hexfile.read_words(build_dir / "features" / "pixels.hex")
    assert len(pixels) == 2 * CFG.size[0] * CFG.size[1]

    left_stream, _ = analysis.write_matcher_files(build_dir / "matcher", 1)
    _, words = hexfile.read_words(build_dir / "matcher" / "left.hex")
    assert [analysis.MatchRecord.decode(w) for w in words] == left_stream

    result = analysis.write_binner_files(build_dir / "binner", 1, view=1)
    _, words = hexfile.read_words(build_dir / "binner" / "bins.hex")
    assert words == result.words
    meta = (build_dir / "binner" / "meta.txt").read_text().split()
    assert int(meta[6]) == CFG.grid_cols * CFG.grid_rows
