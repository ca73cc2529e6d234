"""Assembly core simulator and feeder checks."""

import numpy as np
import pytest

from amv_model import assembly, ldlt, microcode
from amv_model import fpformat as fp

from test_assembly import random_frame

ONE = fp.ONE
TWO = fp.from_fixed(2, 0)[0]
THREE = fp.from_fixed(3, 0)[0]


def encode(ctl=0, adv=0, k=0, tgt=0, aop=0, neg=0, acc=0, dst=0, ra=0, rb=0,
           mop=0, mr=0, off=0, fld=0):
    return (ctl << 61 | adv << 60 | k << 57 | tgt << 49 | aop << 47
            | neg << 46 | acc << 42 | dst << 36 | ra << 30 | rb << 24
            | mop << 21 | mr << 15 | off << 12 | fld << 9)


HALT = encode(ctl=microcode.CTL_HALT)


def run_words(program, config=(), data=(), grid_h=4):
    core = microcode.AssemblyCore(list(program) + [HALT])
    return core, core.run(grid_h, config, data)


def compare_problem(frame, problem, rng=None):
    regs = microcode.FrameRegisters(grid_recip=frame.grid_recip)
    result = microcode.run_problem(frame, regs, problem, rng=rng)
    reference, bound = assembly.assemble(
        frame, assembly.Weights.from_registers(regs), problem,
        with_bound=True)
    got = result.as_float()
    error = np.abs(got - reference)
    return result, got, reference, error, bound


# Instruction semantics


def test_operands_are_read_before_the_load():
    program = [
        encode(mop=microcode.MOP_LDCF, mr=1),
        encode(mop=microcode.MOP_LDCF, mr=2),
        encode(aop=microcode.AOP_MUL, dst=3, ra=1, rb=2,
               mop=microcode.MOP_LDCF, mr=1),
        encode(mop=microcode.MOP_OUT, mr=3, fld=0),
        encode(mop=microcode.MOP_OUT, mr=1, fld=5),
    ]
    _, result = run_words(program, config=[TWO, THREE, ONE])
    assert fp.to_float(result.records[0][0]) == 6.0
    assert result.records[0][5] == ONE


def test_ldacc_and_macp_pack_together():
    program = [
        encode(mop=microcode.MOP_LDCF, mr=1),
        encode(mop=microcode.MOP_STMAT, mr=1, off=3, fld=6),
        encode(aop=microcode.AOP_MACP, acc=5, dst=2, ra=1, rb=1,
               mop=microcode.MOP_LDACC, mr=5, off=3, fld=6),
        encode(aop=microcode.AOP_MACP, acc=5, dst=4, ra=1, rb=1,
               neg=1),
        encode(mop=microcode.MOP_OUT, mr=2, fld=0),
        encode(mop=microcode.MOP_OUT, mr=4, fld=5),
    ]
    _, result = run_words(program, config=[THREE])
    assert fp.to_float(result.records[0][0]) == 12.0
    assert fp.to_float(result.records[0][5]) == -9.0


def test_vertex_base_and_offsets():
    # store at v0, advance, read back through vhm1 with h = 2 (offset 1)
    program = [
        encode(mop=microcode.MOP_LDCF, mr=1),
        encode(mop=microcode.MOP_STMAT, mr=1, off=1, fld=7, adv=1),
        encode(mop=microcode.MOP_LDMAT, mr=2, off=0, fld=7),
        encode(mop=microcode.MOP_LDMAT, mr=3, off=2, fld=7),
        encode(mop=microcode.MOP_OUT, mr=2, fld=0),
        encode(mop=microcode.MOP_OUT, mr=3, fld=5),
    ]
    core, result = run_words(program, config=[THREE], grid_h=2)
    assert result.records[0][0] == THREE
    assert result.records[0][5] == fp.ZERO
    assert core.matrix[1][7] == THREE


def test_branches_and_tags():
    negative_zero = fp.ZERO | (1 << fp.SIGN_BIT)
    program = [
        encode(mop=microcode.MOP_LDCF, mr=1),
        encode(mop=microcode.MOP_LDCF, mr=2),
        encode(mop=microcode.MOP_LDIN, mr=3, ctl=microcode.CTL_BTAG, k=3,
               tgt=5),
        encode(mop=microcode.MOP_OUT, mr=1, fld=5),
        HALT,
        encode(ctl=microcode.CTL_BEQ, ra=1, rb=2, tgt=8),
        encode(mop=microcode.MOP_OUT, mr=1, fld=5),
        HALT,
        encode(ctl=microcode.CTL_BLT, ra=2, rb=3, tgt=11),
        encode(mop=microcode.MOP_OUT, mr=1, fld=5),
        HALT,
        encode(mop=microcode.MOP_OUT, mr=3, fld=5),
    ]
    _, result = run_words(program, config=[fp.ZERO, negative_zero],
                          data=[(3, ONE)])
    assert result.records == [(fp.ZERO,) * 5 + (ONE,)]


def test_mul_negate_and_overflow():
    big = fp.from_fixed(1 << 30, 0)[0]
    program = [
        encode(mop=microcode.MOP_LDCF, mr=1),
        encode(mop=microcode.MOP_LDCF, mr=2),
        encode(aop=microcode.AOP_MUL, dst=3, ra=1, rb=1, neg=1),
        encode(mop=microcode.MOP_OUT, mr=3, fld=5),
    ]
    _, result = run_words(program, config=[THREE, big])
    assert fp.to_float(result.records[0][5]) == -9.0
    assert not result.overflow

    program[2] = encode(aop=microcode.AOP_MUL, dst=3, ra=2, rb=2)
    _, result = run_words(program, config=[THREE, big])
    assert result.overflow


def test_load_and_result_on_one_register_is_refused():
    program = [encode(aop=microcode.AOP_MUL, dst=1, ra=0, rb=0,
                      mop=microcode.MOP_LDCF, mr=1)]
    with pytest.raises(microcode.CoreError):
        run_words(program, config=[ONE])


def test_interlock_latencies():
    program = [
        encode(mop=microcode.MOP_LDCF, mr=1),
        encode(aop=microcode.AOP_MUL, dst=2, ra=1, rb=1),
        encode(aop=microcode.AOP_MACP, acc=0, dst=3, ra=2, rb=1),
        encode(mop=microcode.MOP_OUT, mr=3, fld=5),
    ]
    _, result = run_words(program, config=[TWO])
    # ldcf at 0, mul at 2, macp at 7, out at 19, halt at 20
    assert result.cycles == 21


# Feeder


def test_feeder_stream_layout():
    frame = random_frame(1, 4, 3, fill=1.0)
    frame.bins[0] = assembly.encode_bin([(4, 4, 8, 4, 9)] * 3)
    frame.bins[1] = 0
    frame.bins[2] = assembly.encode_bin([(4, 4, 8, 4, 9)])
    regs = microcode.FrameRegisters(grid_recip=frame.grid_recip)
    config, data = microcode.feed(frame, regs, 1)
    assert len(config) == 13
    assert config[3] == fp.ZERO and config[4] == regs.lambda_edge
    assert fp.to_float(config[6]) == frame.match_count()

    # vertex 0 has three records, vertex 1 none, vertex 2 sits on the last row
    assert [tag for tag, _ in data[:19]] == [2] * 19
    assert [tag for tag, _ in data[19:28]] == [0] * 9
    assert all(word == fp.ZERO for _, word in data[23:28])
    assert [tag for tag, _ in data[28:37]] == [0] * 9
    assert data[-1] == (microcode.TAG_END, fp.ZERO)


def test_feeder_match_words():
    frame = random_frame(2, 3, 3, fill=0.0, step=(16.0, 16.0))
    frame.saliency[:] = 1 << 15
    frame.bins[0] = assembly.encode_bin([(4 * 4, 4 * 12, 4 * 10, 4 * 11, 128)])
    regs = microcode.FrameRegisters(grid_recip=frame.grid_recip)
    _, data = microcode.feed(frame, regs, 0)
    words = [fp.to_float(word) for _, word in data[4:9]]

    # s c = 1/4, fractions 1/4 across and 3/4 down, target (10 - 4) / 2
    np.testing.assert_allclose(
        words, [0.25 * 0.75 * 0.25, 0.25 * 0.75 * 0.75, 0.25 * 0.25 * 0.25,
                0.25 * 0.25 * 0.75, 0.25 * 3.0], rtol=2 ** -23)


# Program against the float64 assembly


@pytest.mark.parametrize("problem", range(4))
@pytest.mark.parametrize("size,fill,previous,cut", [
    ((5, 4), 0.9, True, False),
    ((12, 18), 0.8, False, False),
    ((32, 18), 0.9, True, False),
    ((6, 2), 1.0, True, False),
    ((9, 7), 0.0, True, False),
    ((9, 7), 0.0, False, True),
    ((20, 14), 1.0, True, True),
])
def test_program_matches_float_assembly(problem, size, fill, previous, cut):
    frame = random_frame(31 * problem + size[0], *size, fill=fill,
                         previous=previous, scene_cut=cut)
    result, got, reference, error, bound = compare_problem(frame, problem)
    print(f"problem {problem} grid {size}: {len(result.records)} records, "
          f"worst error {np.max(error / np.maximum(bound, 1e-300)):.3f} "
          "of its bound")
    assert len(result.records) == frame.vertices
    assert not result.overflow
    assert np.all(error <= bound)


def test_bound_catches_a_missing_term():
    frame = random_frame(4, 10, 6, fill=0.8)
    _, got, reference, error, bound = compare_problem(frame, 0)
    assert np.all(error <= bound)

    # a reference without the anchor, or with the temporal term of a scene
    # cut, must fail
    regs = microcode.FrameRegisters(grid_recip=frame.grid_recip)
    weights = assembly.Weights.from_registers(regs)
    weights.anchor = 0.0
    other = assembly.assemble(frame, weights, 0)
    assert np.any(np.abs(got - other) > bound)
    frame.scene_cut = True
    other = assembly.assemble(frame, assembly.Weights.from_registers(regs), 0)
    assert np.any(np.abs(got - other) > bound)


def test_program_ignores_state_left_from_before():
    frame = random_frame(8, 14, 11, fill=0.9)
    regs = microcode.FrameRegisters(grid_recip=frame.grid_recip)
    clean = microcode.run_problem(frame, regs, 2)
    dirty = microcode.run_problem(frame, regs, 2,
                                  rng=np.random.default_rng(99))
    assert clean.records == dirty.records


def test_program_keeps_pace_at_the_four_point_cap():
    w, h = 32, 18
    rng = np.random.default_rng(5)
    bins = [0] * (w * h)
    for column in range(w - 1):
        for row in range(h - 1):
            bins[column * h + row] = assembly.encode_bin(
                [(int((column + rng.random()) * 40),
                  int((row + rng.random()) * 32), 600, 300, 200)
                 for _ in range(4)])
    frame = assembly.AssemblyInput(
        w, h, assembly.grid_recip_word(10.0, 8.0), bins,
        rng.integers(0, 1 << 16, w * h), rng.integers(0, 1 << 16, w * h))
    regs = microcode.FrameRegisters(grid_recip=frame.grid_recip)
    result = microcode.run_problem(frame, regs, 0)
    steady = np.array(result.vertex_cycles[1:])
    print(f"cycles per vertex at the cap: mean {steady.mean():.1f}, "
          f"largest {steady.max()}")
    assert steady.mean() <= 111


def test_run_program_takes_word_tag_pairs():
    frame = random_frame(12, 4, 3, fill=1.0)
    regs = microcode.FrameRegisters(grid_recip=frame.grid_recip)
    config, data = microcode.feed(frame, regs, 0)
    program = microcode.load_program(microcode.default_program_path())
    records, overflow = microcode.run_program(
        program, 3, config, [(word, tag) for tag, word in data])
    assert records == microcode.run_problem(frame, regs, 0).records
    assert not overflow


def test_generated_vectors(build_dir):
    results = microcode.gen_asm_vectors(3, build_dir, 6, 5)
    lines = (build_dir / "problem0.exp").read_text().splitlines()
    assert lines[0].startswith("//")
    assert len(lines) == 31
    assert int(lines[1], 16) == microcode.record_words(
        results["problem0"].records[0])
    meta = (build_dir / "problem1.meta").read_text().split()
    assert meta[0] == "5" and meta[3] == "30" and meta[4] == "0"


@pytest.mark.parametrize("problem", [0, 1])
def test_assembled_words_solve_within_half_pixel(problem):
    frame = random_frame(40 + problem, 32, 18, fill=0.8)
    regs = microcode.FrameRegisters(grid_recip=frame.grid_recip)
    result = microcode.run_problem(frame, regs, problem)
    system = ldlt.from_grid(result.records, frame.grid_h)
    x, _, failed = ldlt.solve(system)
    assert not failed

    # compare with float64 on the float64 assembly, not on the same words
    reference = assembly.solve(
        assembly.assemble(frame, assembly.Weights.from_registers(regs),
                          problem), frame.grid_h)
    comparison = ldlt.compare(x, reference, h=frame.grid_h)
    print(comparison.report(5))
    assert comparison.share >= 0.999
