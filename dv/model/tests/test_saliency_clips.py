"""Saliency map range on the test clips"""

import numpy as np
import pytest

from amv_model import clips, saliency
from amv_model import input as scaler

CLIP_LIMIT = 0.01
FRAMES = 2

# Clip view size, source size, analysis size flag, analysis step and grid
SIZES = {
    "256x144": (clips.VIEW_WIDTH, clips.VIEW_HEIGHT, clips.SOURCE_SIZE, True,
                5120, 33, 19),
    "512x288": (1920, 1080, "1920x1080", False, 15360, 192, 108),
}


def clip_samples(source, size):
    """Saliency map words of both views of the first frames of a clip."""
    width, height, source_size, small, step, cols, rows = SIZES[size]
    in_cfg = scaler.InputConfig(view_w=width, view_h=height, small=small,
                                step_x=step, step_y=step, grid_cols=cols,
                                grid_rows=rows, stride=8 * width)
    sal_cfg = saliency.SaliencyConfig(small=small, step_x=step, step_y=step,
                                      grid_cols=cols, grid_rows=rows)

    # Scale the disparity and keystone with the view
    ratio = height / clips.VIEW_HEIGHT
    default = clips.Shift()
    shift = clips.Shift(near=default.near * ratio, far=default.far * ratio,
                        keystone=default.keystone * ratio)

    samples = []
    for left in clips.source_frames(source, FRAMES, width, height,
                                    source_size):
        right = clips.right_view(left, shift)
        views = clips.unpack_frame(clips.pack_frame(left, right))
        images = scaler.analysis_image(views[:, :width], views[:, width:],
                                       in_cfg)
        for rgb8, luma8 in images:
            result = saliency.view_fixed(rgb8, luma8, sal_cfg)
            assert result.saliency.max() < saliency.SALIENCY_MAX
            samples.append(result.map_saliency.reshape(-1))
    return np.concatenate(samples)


@pytest.mark.parametrize("size", sorted(SIZES))
def test_saliency_samples_seldom_clip(size):
    total = 0
    clipped = 0
    for source in sorted(clips.SOURCES):
        samples = clip_samples(source, size)
        count = int(np.count_nonzero(samples == saliency.MAP_MAX))
        share = count / samples.size
        print(f"{size} {source}: {count} of {samples.size} saliency samples "
              f"clip ({100 * share:.3f} %), mean {samples.mean():.0f}")
        assert share <= CLIP_LIMIT
        total += samples.size
        clipped += count
    print(f"{size}: {100 * clipped / total:.3f} % of {total} samples clip")
    assert clipped <= CLIP_LIMIT * total
