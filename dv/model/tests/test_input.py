"""Input unit model tests"""

import numpy as np
import pytest

from amv_model import hexfile
from amv_model import input as inp
from amv_model.input import RESET, InputConfig, StreamBeat


def full_size_config():
    return InputConfig(view_w=1920, view_h=1080, small=False, step_x=15360,
                       step_y=15360, grid_cols=192, grid_rows=108,
                       recip_x=6553, recip_y=6553, stride=15360)


# Scaler arithmetic

def scalar_pixel(view, cfg, a, b, channel):
    """One output channel straight from the formulas, one pixel at a time."""
    height, width = view.shape[:2]

    def position(index, step, size):
        raw = (((2 * index + 1) * step) >> 1) - 2048
        return min(max(raw, 0), 4096 * (size - 1))

    x = position(a, cfg.step_x, width)
    y = position(b, cfg.step_y, height)
    i, f = x >> 12, (x >> 4) & 255
    j, g = y >> 12, (y >> 4) & 255

    def across(row):
        left = int(view[row, i, channel])
        right = int(view[row, min(i + 1, width - 1), channel])
        return (left * (256 - f) + right * f + 8) >> 4

    total = across(j) * (256 - g) + across(min(j + 1, height - 1)) * g
    return min((total + 8192) >> 14, 255)


@pytest.mark.parametrize("view_w, view_h, step_x, step_y", [
    (320, 180, 5120, 5120),
    (160, 180, 2560, 5120),
    (200, 100, 3200, 2844),
    (700, 400, 5600, 5689),
])
def test_scaler_matches_scalar_formulas(view_w, view_h, step_x, step_y):
    cfg = InputConfig(view_w=view_w, view_h=view_h, step_x=step_x,
                      step_y=step_y, small=view_w <= 320)
    left, _ = inp.random_views(3, view_w, view_h)
    out = inp.scale_view(left, cfg)
    out_w, out_h = cfg.size
    assert out.shape == (out_h, out_w, 3)
    rng = np.random.default_rng(5)
    points = [(0, 0), (out_w - 1, out_h - 1), (out_w - 1, 0), (0, out_h - 1)]
    points += [(int(rng.integers(0, out_w)), int(rng.integers(0, out_h)))
               for _ in range(300)]
    for a, b in points:
        for channel in range(3):
            assert out[b, a, channel] == scalar_pixel(left, cfg, a, b,
                                                      channel), (a, b)


def test_unit_step_rounds_and_clamps():
    cfg = InputConfig(view_w=256, view_h=144, step_x=4096, step_y=4096)
    values = np.arange(256 * 144 * 3).reshape(144, 256, 3) % 1024
    out = inp.scale_view(values, cfg)
    assert np.array_equal(out, np.minimum((values + 2) >> 2, 255))
    assert out.max() == 255


def test_scaler_follows_float_bilinear():
    cfg = InputConfig()
    left, _ = inp.random_views(9, cfg.view_w, cfg.view_h)
    out = inp.scale_view(left, cfg).astype(float)
    xs = np.clip(np.arange(256) * 1.25 + 0.125, 0, 319)
    ys = np.clip(np.arange(144) * 1.25 + 0.125, 0, 179)
    x0 = np.floor(xs).astype(int)
    y0 = np.floor(ys).astype(int)
    fx = (xs - x0)[None, :, None]
    fy = (ys - y0)[:, None, None]
    x1 = np.minimum(x0 + 1, 319)
    y1 = np.minimum(y0 + 1, 179)
    view = left.astype(float) / 4
    ideal = ((1 - fy) * ((1 - fx) * view[y0][:, x0] + fx * view[y0][:, x1])
             + fy * ((1 - fx) * view[y1][:, x0] + fx * view[y1][:, x1]))
    assert np.max(np.abs(out - np.minimum(ideal, 255))) <= 1.0


def test_luma_weights():
    rgb = np.array([[255, 255, 255], [0, 0, 0], [255, 0, 0], [0, 255, 0],
                    [0, 0, 255], [10, 20, 30]])
    assert inp.luma(rgb).tolist() == [255, 0, 77, 149, 29, 18]


def test_analysis_stream_order_and_flags():
    cfg = InputConfig(view_w=64, view_h=36, step_x=1024, step_y=1024)
    left, right = inp.random_views(2, 64, 36)
    words = inp.analysis_stream(left, right, cfg)
    assert len(words) == 2 * 256 * 144
    images = inp.analysis_image(left, right, cfg)
    for index in (0, 255, 256, 511, 512, 70000, len(words) - 1):
        line, a = divmod(index, 256)
        b, view = divmod(line, 2)
        rgb8, luma8 = images[view]
        word = words[index]
        assert word & 0xFF == rgb8[b, a, 2]
        assert word >> 8 & 0xFF == rgb8[b, a, 1]
        assert word >> 16 & 0xFF == rgb8[b, a, 0]
        assert word >> 24 & 0xFF == luma8[b, a]
        assert word >> 32 & 1 == int(a == 0 and b == 0)
        assert word >> 33 & 1 == int(a == 255)
        assert word >> 34 & 1 == view


# Thumbnail

@pytest.mark.parametrize("make", [InputConfig, full_size_config])
def test_thumbnail_samples_the_containing_pixel(make):
    cfg = make()
    out_w, out_h = cfg.size
    analysis = np.arange(out_w * out_h).reshape(out_h, out_w) % 251
    records = inp.thumbnail(analysis, cfg)
    assert len(records) == cfg.grid_cols * cfg.grid_rows
    order = [(record.row, record.column) for record in records]
    assert order == sorted(order)
    step_x = cfg.step_x / 4096
    step_y = cfg.step_y / 4096
    grid = 10
    for record in records:
        a = int(np.floor((grid * record.column + 0.5) / step_x))
        b = int(np.floor((grid * record.row + 0.5) / step_y))
        assert record.luma == analysis[b, a], (record.column, record.row)
        assert inp.ThumbRecord.decode(record.encode()) == record


def test_thumbnail_drops_vertices_outside_the_image():
    cfg = InputConfig(view_w=160, view_h=90, step_x=2560, step_y=2560,
                      grid_cols=32, grid_rows=18)
    records = inp.thumbnail(np.zeros((144, 256), dtype=int), cfg)
    kx, ky = inp.thumb_steps(cfg)
    assert kx == ky == 4096
    assert {record.column for record in records} == set(range(16))
    assert {record.row for record in records} == set(range(9))


def test_thumbnail_one_vertex_a_line():
    cfg = InputConfig(step_x=5120, step_y=5120, recip_x=65535,
                      recip_y=65535, grid_cols=200, grid_rows=100)
    records = inp.thumbnail(np.zeros((144, 256), dtype=int), cfg)
    assert len(records) == 100 * 200
    kx, _ = inp.thumb_steps(cfg)
    assert kx > 65536


# Frame reader

@pytest.mark.parametrize("cfg", [
    InputConfig(view_w=37, view_h=5, address=0x12_3456_7FE7, stride=4000),
    InputConfig(view_w=37, view_h=5, top_bottom=True, address=0xFFF_FF00,
                stride=200),
    InputConfig(view_w=320, view_h=12, address=0x40_0000, stride=2560),
    InputConfig(view_w=64, view_h=8, top_bottom=True, address=0x80,
                stride=4096),
])
def test_reader_stream_and_bursts(cfg):
    left, right = inp.random_views(4, cfg.view_w, cfg.view_h)
    left_words = inp.pixel_words(left)
    right_words = inp.pixel_words(right)
    memory = inp.frame_memory(left_words, right_words, cfg)
    result = inp.read_frame(memory, cfg)
    expected = inp.frame_stream(left_words, right_words)
    assert result.stream == expected
    assert not result.truncated

    # Bursts in frame order, never across 4 KB, covering every beat once
    covered = []
    for address, length in result.bursts:
        assert 1 <= length <= 16
        assert address % 32 == 0
        assert address >> 12 == (address + 32 * length - 1) >> 12
        covered += [address + 32 * beat for beat in range(length)]
    wanted = []
    for address, pixels in inp.segments(cfg):
        wanted += [address + 32 * beat for beat in range(-(-pixels // 8))]
    assert covered == wanted
    assert sorted(set(covered)) == sorted(memory)


def test_reader_segment_addresses():
    cfg = InputConfig(view_w=10, view_h=3, top_bottom=True, address=0x1005,
                      stride=0x21F)
    assert inp.segments(cfg) == [(0x1000, 10), (0x1000 + 3 * 0x200, 10),
                                 (0x1200, 10), (0x1000 + 4 * 0x200, 10),
                                 (0x1400, 10), (0x1000 + 5 * 0x200, 10)]
    assert inp.burst_split(0x1FC0, 20) == [(0x1FC0, 2), (0x2000, 16),
                                           (0x2200, 2)]


def test_reader_error_beats_read_as_zero():
    cfg = InputConfig(view_w=20, view_h=4)
    left, right = inp.random_views(6, 20, 4)
    memory = inp.frame_memory(inp.pixel_words(left), inp.pixel_words(right),
                              cfg)
    bad = cfg.address + cfg.stride + 32
    result = inp.read_frame(memory, cfg, error_beats=[bad])
    assert result.truncated
    line = [pixel.data for pixel in result.stream[40:80]]
    assert line[8:16] == [0] * 8
    assert line[:8] == inp.pixel_words(left)[1, :8].tolist()


# Stream input

def beats_of(lengths, user_lines=(0,), start=1):
    out = []
    value = start
    for y, length in enumerate(lengths):
        for x in range(length):
            out.append(StreamBeat(value, x == 0 and y in user_lines,
                                  x == length - 1))
            value += 1
    return out


def datas(frame):
    return [(pixel.data, int(pixel.sof), int(pixel.eol))
            for pixel in frame.pixels]


def test_stream_clean_frame():
    frames = inp.stream_in(beats_of([4, 4]), (2, 2))
    assert len(frames) == 1
    assert datas(frames[0]) == [(1, 1, 0), (2, 0, 0), (3, 0, 0), (4, 0, 1),
                                (5, 0, 0), (6, 0, 0), (7, 0, 0), (8, 0, 1)]
    assert not frames[0].truncated and frames[0].ended


def test_stream_long_and_short_lines():
    frames = inp.stream_in(beats_of([6, 2, 4]), (2, 3))
    assert datas(frames[0]) == [
        (1, 1, 0), (2, 0, 0), (3, 0, 0), (4, 0, 1),
        (7, 0, 0), (8, 0, 0), (0, 0, 0), (0, 0, 1),
        (9, 0, 0), (10, 0, 0), (11, 0, 0), (12, 0, 1)]
    assert frames[0].truncated


def test_stream_early_start_of_frame():
    beats = beats_of([4, 3]) + beats_of([4, 4], start=100)
    beats[6].last = False
    frames = inp.stream_in(beats, (2, 3))
    assert len(frames) == 2
    assert datas(frames[0])[4:] == [(5, 0, 0), (6, 0, 0), (7, 0, 0),
                                    (0, 0, 1)] + [(0, 0, 0)] * 3 + [(0, 0, 1)]
    assert frames[0].truncated and frames[0].ended
    assert datas(frames[1])[0] == (100, 1, 0)
    assert not frames[1].truncated
    assert not frames[1].ended


def test_stream_late_start_of_frame():
    beats = beats_of([2, 2, 1]) + beats_of([2], user_lines=(), start=50)
    beats += beats_of([2, 2], start=60) + beats_of([2, 2], start=70)
    frames = inp.stream_in(beats, (1, 2))
    assert [frame.truncated for frame in frames] == [False, True, False]
    assert datas(frames[1])[0] == (60, 1, 0)


def test_stream_reset_drops_frame_and_flags_nothing():
    beats = beats_of([4, 4]) + beats_of([4, 2], start=20)
    beats[-1].last = False
    beats.append(RESET)
    beats += beats_of([3], user_lines=(), start=40) + beats_of([4, 4],
                                                              start=50)
    frames = inp.stream_in(beats, (2, 2))
    assert [frame.ended for frame in frames] == [True, False, True]
    assert [frame.truncated for frame in frames] == [False, False, False]
    assert len(frames[1].pixels) == 6
    assert datas(frames[2])[0] == (50, 1, 0)


def test_stream_sizes_sampled_per_frame():
    beats = beats_of([4, 4]) + beats_of([6, 6, 6], start=20)
    frames = inp.stream_in(beats, [(2, 2), (3, 3)])
    assert [len(frame.pixels) for frame in frames] == [8, 18]
    assert not any(frame.truncated for frame in frames)


def test_stream_cases_cover_every_check():
    frames = inp.stream_in(*inp.stream_cases(1))
    assert [frame.truncated for frame in frames] == [
        False, True, True, True, True, True, False, True, True, False]
    for frame in frames:
        if frame.ended:
            assert len(frame.pixels) == 2 * frame.width * frame.height
            eols = [index for index, pixel in enumerate(frame.pixels)
                    if pixel.eol]
            assert eols == list(range(2 * frame.width - 1,
                                      len(frame.pixels), 2 * frame.width))


# Unpacking

def test_unpack_coordinates():
    left = np.arange(12).reshape(3, 4)
    right = 100 + np.arange(12).reshape(3, 4)
    stream = inp.frame_stream(left, right) * 2
    records = inp.unpack(stream, 4)
    assert len(records) == 48
    first = records[:24]
    assert first == records[24:]
    for record in first:
        image = right if record.view else left
        assert record.pixel == image[record.y, record.x]
        assert record.sof == (record.x == 0 and record.y == 0
                              and record.view == 0)
        assert inp.UnpackRecord.decode(record.encode()) == record
    assert [(record.x, record.view) for record in first[:8]] == [
        (0, 0), (1, 0), (2, 0), (3, 0), (0, 1), (1, 1), (2, 1), (3, 1)]


# Writers

def test_scaler_writer(build_dir):
    configs = [InputConfig(view_w=64, view_h=36, step_x=1024, step_y=1024),
               InputConfig(view_w=80, view_h=90, top_bottom=True,
                           step_x=1280, step_y=2560, grid_cols=9,
                           grid_rows=10, recip_x=6553, recip_y=6553)]
    rows = inp.write_scaler_files(build_dir, 1, configs)
    _, stream = hexfile.read_words(build_dir / "frame.hex")
    _, unpacked = hexfile.read_words(build_dir / "unpacked.hex")
    _, apix = hexfile.read_words(build_dir / "apix.hex")
    _, thumbs = hexfile.read_words(build_dir / "thumbs.hex")
    assert len(stream) == len(unpacked) == 64 * 36 * 2 + 80 * 90 * 2
    assert len(apix) == 4 * 256 * 144
    assert len(thumbs) == rows[0][-1] + rows[1][-1]
    assert rows[1][5:8] == [64 * 36 * 2, 2 * 256 * 144, rows[0][-1]]
    assert inp.UnpackRecord.decode(unpacked[64 * 36 * 2]).sof
    assert (build_dir / "frames.txt").read_text().count("\n") == 2


def test_stream_in_writer(build_dir):
    frames = inp.write_stream_in_files(build_dir, 2)
    _, beats = hexfile.read_words(build_dir / "beats.hex")
    assert beats.count((1 << 34) - 1) == 1
    _, stream = hexfile.read_words(build_dir / "stream.hex")
    assert len(stream) == sum(len(frame.pixels) for frame in frames)


def test_reader_writer(build_dir):
    cfg = InputConfig(view_w=24, view_h=6, top_bottom=True, stride=128)
    result = inp.write_reader_files(build_dir, 3, cfg)
    _, dram = hexfile.read_words(build_dir / "dram.hex")
    _, bursts = hexfile.read_words(build_dir / "bursts.hex")
    assert len(dram) == 12 * 3
    assert len(bursts) == len(result.bursts) == 12
