"""Stereo clip generation"""

import numpy as np
import pytest
from scipy.ndimage import map_coordinates

from amv_model import clips, fpformat as fp, hexfile


def random_view(seed, height=clips.VIEW_HEIGHT, width=clips.VIEW_WIDTH):
    return np.random.default_rng(seed).integers(0, 256, (height, width, 3), dtype=np.uint8)


def test_pixel_word_layout():
    left = np.zeros((2, 2, 3), dtype=np.uint8)
    left[0, 0] = (255, 0, 1)
    words = clips.pack_frame(left, left)
    assert words.shape == (2, 4)
    assert int(words[0, 0]) == (1020 << 20) | 4
    assert int(words[0, 2]) == (1020 << 20) | 4
    assert int(words.max()) >> 30 == 0

    channels = clips.unpack_frame(words)
    assert np.array_equal(channels[:, :2] >> 2, left)
    assert not np.any(channels & 3)


def test_packing_shapes():
    left, right = random_view(1), random_view(2)
    assert clips.pack_frame(left, right, "side-by-side").shape == (180, 640)
    assert clips.pack_frame(left, right, "top-bottom").shape == (360, 320)
    assert clips.pack_frame(left, right, "side-by-side", half=True).shape == (180, 320)
    assert clips.pack_frame(left, right, "top-bottom", half=True).shape == (180, 320)

    words = clips.pack_frame(left, right, "top-bottom")
    assert np.array_equal(clips.unpack_frame(words[180:]) >> 2, right)


def test_half_resolution_averages_pairs():
    view = np.zeros((2, 4, 3), dtype=np.uint8)
    view[0, :, 0] = [10, 13, 255, 254]
    half = clips.halve(view, axis=1)
    assert list(half[0, :, 0]) == [12, 255]


def test_integer_disparity_is_a_shift():
    left = random_view(3)
    right = clips.right_view(left, clips.Shift(near=5.0, far=5.0, keystone=0.0))
    assert np.array_equal(right[:, :-5], left[:, 5:])

    # columns past the edge repeat the last left column
    assert np.array_equal(right[:, -5:], np.repeat(left[:, -1:], 5, axis=1))


def test_fractional_shift_matches_independent_interpolation():
    left = random_view(4)
    shift = clips.Shift(near=3.3, far=-1.7, keystone=clips.KEYSTONE_LIMIT)
    right = clips.right_view(left, shift)

    height, width = left.shape[:2]
    y, x = np.mgrid[0:height, 0:width].astype(float)
    disparity, vertical = shift.fields(x, y)
    expected = np.stack([
        map_coordinates(left[..., channel].astype(float), [y - vertical, x + disparity],
                        order=1, mode="nearest")
        for channel in range(3)], axis=-1)
    difference = np.abs(right.astype(int) - np.floor(expected + 0.5).astype(int))
    print(f"largest difference {difference.max()}, share differing {np.mean(difference > 0):.2e}")
    assert difference.max() <= 1
    assert np.mean(difference > 0) < 1e-3


def test_keystone_within_limit():
    y, x = np.mgrid[0:clips.VIEW_HEIGHT, 0:clips.VIEW_WIDTH]
    _, vertical = clips.Shift().fields(x, y)
    assert np.max(np.abs(vertical)) == pytest.approx(11.0 / 6.0)
    assert np.max(np.abs(vertical)) <= 11.0 * clips.VIEW_HEIGHT / 1080


@pytest.mark.parametrize("source", sorted(clips.SOURCES))
def test_clip_files(source, build_dir):
    frames = 2
    shift = clips.Shift(near=4.0, far=1.0)
    names = clips.make_clip(build_dir, source, frames, "side-by-side", shift=shift)
    assert len(names) == frames + 1

    lefts = clips.source_frames(source, frames)
    assert lefts.std() > 1.0
    for index in range(frames):
        header, words = hexfile.read_words(names[index])
        assert header.startswith(f"{source} frame {index} side-by-side 640x180")
        words = np.array(words, dtype=np.uint32).reshape(180, 640)
        channels = clips.unpack_frame(words) >> 2
        assert np.array_equal(channels[:, :320], lefts[index])
        assert np.array_equal(channels[:, 320:], clips.right_view(lefts[index], shift))

    # first vertex is the top-left corner, where the keystone is largest
    header, words = hexfile.read_words(names[-1])
    assert len(words) == 32 * 18 * 2
    assert fp.signed(words[0], 32) == 4 * 4096
    assert fp.signed(words[1], 32) == int(clips.KEYSTONE_LIMIT * 4096)
    assert fp.signed(words[2 * 17 + 1], 32) == -int(clips.KEYSTONE_LIMIT * 4096)
