"""Register sets of the top-level test generators"""

import sys
from pathlib import Path

from amv_model import config, inline

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))

import gen_e2e as e2e  # noqa: E402
import gen_inline  # noqa: E402

MARGINS = range(inline.MARGIN_MAX + 1)


def refusals(words, inline_build, margins):
    """Code of every margin at which the model's check refuses the set."""
    delay = words["OUT_DELAY"] & 0x3F
    codes = {margin: config.config_error(dict(words, OUT_DELAY=delay | margin << 16), inline_build)
             for margin in margins}
    return {margin: code for margin, code in codes.items() if code}


def test_memory_to_memory_sets_pass():
    sets = {
        "default": e2e.register_words(),
        "e2e_baseline2": e2e.register_words(baseline=2.0, first=-0.5, last=1.5),
        "e2e_short_band": e2e.register_words(grid_rows=e2e.SHORT_BAND_ROWS),
        "e2e_margin": dict(e2e.register_words(), OUT_DELAY=12 | inline.MARGIN_MAX << 16),
        "small view": e2e.register_words(view_w=e2e.SMALL_VIEW_W, view_h=e2e.SMALL_VIEW_H),
    }
    for name, words in sets.items():
        margin = words["OUT_DELAY"] >> 16 & 0x3F
        print(f"{name}: margin {margin}, delay {words['OUT_DELAY'] & 0x3F}")
        assert refusals(words, False, [margin]) == {}, name


def delay_margins(delay, step_y):
    """Margins that the generator can take at a delay, those that make no granted row wait."""
    return [margin for margin in MARGINS if not config.wait_error(delay, margin, step_y)]


def test_inline_sets_pass_at_every_margin():
    # The generator takes its margin from the reach of the rendered frames and stops at one that
    # makes a granted row wait, so every other margin is tried
    for test, case in gen_inline.TESTS.items():
        base = dict(case.registers) if case.registers is not None else e2e.register_words()
        margins = delay_margins(case.delay, gen_inline.STEP_Y) if case.margin is None else [case.margin]
        for index in range(len(case.clips)):
            if index in case.refused:
                continue
            words = dict(base, **case.words.get(index, {}), OUT_DELAY=case.delay)
            assert refusals(words, True, margins) == {}, (test, index)
        print(f"{test}: delay {case.delay}, {len(case.clips)} frames pass")

    for views in range(1, 10):
        for delay in (gen_inline.DELAY_MIN, gen_inline.DELAY_MAX):
            words = dict(gen_inline.stream_words(views), OUT_DELAY=delay)
            step_y = words["PANEL_STEP"] >> 16
            assert refusals(words, True, delay_margins(delay, step_y)) == {}, (views, delay)
