"""Assembly core instruction-set simulator and feeder."""

from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

from . import fpformat as fp
from .assembly import (COORD_W, ENTRIES, ENTRY_W, CONF_W, WARP_FRAC,
                       AssemblyInput, encode_bin, grid_recip_word,
                       problem_axis)

PROGRAM_DEPTH = 256
REGISTERS = 64
ACCUMULATORS = 16
SLOTS = 128
SLOT_WORDS = 8
RECORD_WORDS = 6
ACC_MASK = (1 << fp.ACC_W) - 1

TAG_END = 4
DATA_TAG_LSB = 32

# Operation codes
AOP_NOP, AOP_MAC, AOP_MACP, AOP_MUL = range(4)
MOP_NOP, MOP_LDIN, MOP_LDCF, MOP_LDMAT, MOP_LDACC, MOP_STMAT, MOP_OUT = range(7)
CTL_NONE, CTL_JMP, CTL_BEQ, CTL_BLT, CTL_BTAG, CTL_HALT = range(6)

# Issue latencies of the interlock, in cycles to the first dependent issue
LOAD_LATENCY = 2
MUL_LATENCY = 5
MACP_LATENCY = 12
BRANCH_PENALTY = 1

# Feeder fixed point
MAP_FRAC = 16
FRACTION_BITS = 16
RECIP_FRAC = 16
POSITION_FRAC = 2
WEIGHT_FRAC = 56
TARGET_FRAC = 27
SEED_WORD = fp.pack_scaled(0, 1, -17)[0]
RING_WORD = fp.pack_scaled(0, SLOTS, 0)[0]


@dataclass
class Instruction:
    ctl: int
    adv: int
    k: int
    tgt: int
    aop: int
    neg: int
    acc: int
    dst: int
    ra: int
    rb: int
    mop: int
    mr: int
    off: int
    fld: int

    @classmethod
    def decode(cls, word):
        def bits(high, low):
            return (word >> low) & ((1 << (high - low + 1)) - 1)
        if bits(8, 0):
            raise ValueError(f"unused bits set in 0x{word:016x}")
        return cls(ctl=bits(63, 61), adv=bits(60, 60), k=bits(59, 57),
                   tgt=bits(56, 49), aop=bits(48, 47), neg=bits(46, 46),
                   acc=bits(45, 42), dst=bits(41, 36), ra=bits(35, 30),
                   rb=bits(29, 24), mop=bits(23, 21), mr=bits(20, 15),
                   off=bits(14, 12), fld=bits(11, 9))

    def reads(self):
        """Registers whose values the instruction reads."""
        regs = set()
        if self.aop != AOP_NOP or self.ctl in (CTL_BEQ, CTL_BLT):
            regs |= {self.ra, self.rb}
        if self.mop in (MOP_STMAT, MOP_OUT):
            regs.add(self.mr)
        return regs

    def load_target(self):
        if self.mop in (MOP_LDIN, MOP_LDCF, MOP_LDMAT):
            return self.mr
        return None

    def arith_target(self):
        if self.aop in (AOP_MACP, AOP_MUL):
            return self.dst
        return None


def load_program(path):
    """Instructions of a hex image, one 64-bit word a line, // comments."""
    words = []
    for line in Path(path).read_text().splitlines():
        line = line.split("//")[0].strip()
        if line:
            words.append(int(line, 16))
    if len(words) > PROGRAM_DEPTH:
        raise ValueError("program longer than the program RAM")
    words += [0] * (PROGRAM_DEPTH - len(words))
    return words


def default_program_path():
    return Path(__file__).resolve().parents[3] / "sw" / "microcode" / \
        "assembly.hex"


class CoreError(Exception):
    pass


@dataclass
class RunResult:
    records: list
    overflow: bool
    cycles: int
    instructions: int
    vertex_cycles: list = field(default_factory=list)

    def as_float(self):
        return np.array([[fp.to_float(word) for word in record]
                         for record in self.records])


class AssemblyCore:
    """One assembly core: registers, accumulators, matrix memory and record."""

    def __init__(self, program, rng=None):
        self.program = [Instruction.decode(word) for word in program]
        self.registers = [fp.ZERO] * REGISTERS
        self.matrix = [[fp.ZERO] * SLOT_WORDS for _ in range(SLOTS)]
        self.record = [fp.ZERO] * RECORD_WORDS

        # Registers and the matrix memory are not reset, so a test may start
        # them from random words to show that the program never relies on them
        if rng is not None:
            self.registers = [random_word(rng) for _ in range(REGISTERS)]
            self.matrix = [[random_word(rng) for _ in range(SLOT_WORDS)]
                           for _ in range(SLOTS)]

    def run(self, grid_h, config, data, max_steps=50_000_000):
        """Run the program once on the given FIFO contents."""
        config = list(config)
        data = list(data)
        config_pos = 0
        data_pos = 0
        pc = 0
        vb = 0
        tag = 0
        acc = [0] * ACCUMULATORS
        overflow = False
        records = []
        offsets = (0, 1, grid_h - 1, grid_h, grid_h + 1)

        # interlock timing
        cycle = 0
        ready = [0] * REGISTERS
        vertex_cycles = []
        last_push = 0

        steps = 0
        while True:
            steps += 1
            if steps > max_steps:
                raise CoreError("program did not halt")
            ins = self.program[pc]
            load_target = ins.load_target()
            arith_target = ins.arith_target()
            if load_target is not None and load_target == arith_target:
                raise CoreError(f"pc {pc}: load and result share r{load_target}")

            # issue when every register it touches is ready
            touched = ins.reads()
            for reg in (load_target, arith_target):
                if reg is not None:
                    touched.add(reg)
            issue = max([cycle] + [ready[reg] for reg in touched])

            # step 1: operands
            a = self.registers[ins.ra]
            b = self.registers[ins.rb]
            m = self.registers[ins.mr]

            # step 2: memory operation
            slot = (vb + offsets[ins.off]) % SLOTS if ins.off < 5 else None
            if ins.mop in (MOP_LDMAT, MOP_LDACC, MOP_STMAT) and slot is None:
                raise CoreError(f"pc {pc}: vertex offset code {ins.off}")
            if ins.mop == MOP_LDIN:
                if data_pos >= len(data):
                    raise CoreError(f"pc {pc}: data FIFO read past its end")
                tag, self.registers[ins.mr] = data[data_pos]
                data_pos += 1
                ready[ins.mr] = issue + LOAD_LATENCY
            elif ins.mop == MOP_LDCF:
                if config_pos >= len(config):
                    raise CoreError(f"pc {pc}: configuration FIFO empty")
                self.registers[ins.mr] = config[config_pos]
                config_pos += 1
                ready[ins.mr] = issue + LOAD_LATENCY
            elif ins.mop == MOP_LDMAT:
                self.registers[ins.mr] = self.matrix[slot][ins.fld]
                ready[ins.mr] = issue + LOAD_LATENCY
            elif ins.mop == MOP_LDACC:
                index = ins.mr & (ACCUMULATORS - 1)
                value = fp.addend_value(self.matrix[slot][ins.fld])
                acc[index] = (acc[index] + value) & ACC_MASK
            elif ins.mop == MOP_STMAT:
                self.matrix[slot][ins.fld] = m
            elif ins.mop == MOP_OUT:
                if ins.fld >= RECORD_WORDS:
                    raise CoreError(f"pc {pc}: record field {ins.fld}")
                self.record[ins.fld] = m
                if ins.fld == RECORD_WORDS - 1:
                    records.append(tuple(self.record))
                    vertex_cycles.append(issue - last_push)
                    last_push = issue
            elif ins.mop != MOP_NOP:
                raise CoreError(f"pc {pc}: memory operation {ins.mop}")

            # step 3: arithmetic operation
            if ins.aop in (AOP_MAC, AOP_MACP):
                term, flag = fp.term(a, b, ins.neg)
                overflow |= flag
                acc[ins.acc] = (acc[ins.acc] + term) & ACC_MASK
                if ins.aop == AOP_MACP:
                    word, flag = fp.normalize(signed_acc(acc[ins.acc]))
                    overflow |= flag
                    self.registers[ins.dst] = word
                    acc[ins.acc] = 0
                    ready[ins.dst] = issue + MACP_LATENCY
            elif ins.aop == AOP_MUL:
                word, flag = fp.mul(a, b)
                overflow |= flag
                self.registers[ins.dst] = negate(word) if ins.neg else word
                ready[ins.dst] = issue + MUL_LATENCY

            # step 4: control
            cycle = issue + 1
            next_pc = (pc + 1) % PROGRAM_DEPTH
            taken = False
            if ins.ctl == CTL_JMP:
                taken = True
            elif ins.ctl == CTL_BEQ:
                taken = fp.to_float(a) == fp.to_float(b)
            elif ins.ctl == CTL_BLT:
                taken = fp.to_float(a) < fp.to_float(b)
            elif ins.ctl == CTL_BTAG:
                taken = tag == ins.k
            elif ins.ctl == CTL_HALT:
                break
            elif ins.ctl != CTL_NONE:
                raise CoreError(f"pc {pc}: control operation {ins.ctl}")
            if taken:
                next_pc = ins.tgt
                cycle += BRANCH_PENALTY
            if ins.adv:
                vb = (vb + 1) % SLOTS
            pc = next_pc

        if data_pos != len(data) or config_pos != len(config):
            raise CoreError(f"halted with {len(data) - data_pos} data and "
                            f"{len(config) - config_pos} configuration words "
                            "unread")
        return RunResult(records=records, overflow=overflow, cycles=cycle,
                         instructions=steps, vertex_cycles=vertex_cycles)


def signed_acc(value):
    return value - (1 << fp.ACC_W) if value >> (fp.ACC_W - 1) else value


def negate(word):
    if fp.is_zero(word):
        return word
    return word ^ (1 << fp.SIGN_BIT)


def random_word(rng):
    """A random valid solver word."""
    if rng.random() < 0.1:
        return fp.ZERO
    return (int(rng.integers(0, 2)) << fp.SIGN_BIT
            | int(rng.integers(0, 64)) << fp.EXP_LSB
            | fp.MAN_HIDDEN | int(rng.integers(0, fp.MAN_HIDDEN)))


# Feeder


@dataclass
class FrameRegisters:
    """Register words that the feeder reads, as the frame context holds them."""

    lambda_t: int = 0x12A3_D70A
    lambda_pt: int = fp.ONE
    lambda_sal: int = 0x1BA0_0000
    lambda_edge: int = 0x21FA_0000
    anchor: int = 0x0E80_0000
    grid_recip: int = 0


def entry_fields(word, index):
    entry = (word >> (ENTRY_W * index)) & ((1 << ENTRY_W) - 1)
    mask = (1 << COORD_W) - 1
    coords = [(entry >> (COORD_W * field)) & mask for field in range(4)]
    confidence = (entry >> (4 * COORD_W)) & ((1 << CONF_W) - 1)
    return coords, confidence


def usable_entries(bins, grid_w, grid_h):
    """(vertex, coords, confidence) of every entry the feeder passes on."""
    out = []
    for k, word in enumerate(bins):
        column, row = divmod(k, grid_h)
        if row + 1 >= grid_h or column + 1 >= grid_w:
            continue
        for index in range(ENTRIES):
            coords, confidence = entry_fields(word, index)
            if confidence:
                out.append((k, coords, confidence))
    return out


def match_count(bins, grid_w, grid_h):
    return len(usable_entries(bins, grid_w, grid_h))


def cell_fraction(position, recip, cell):
    """u1.16 fraction of a u12.2 position within a cell."""
    value = position * recip - (cell << (RECIP_FRAC + POSITION_FRAC))
    value = min(max(value, 0), 1 << (RECIP_FRAC + POSITION_FRAC))
    return value >> POSITION_FRAC


def bilinear_weights(fx, fy):
    """Cell weights in units of 2^-32 for vertices k, k+1, k+h, k+h+1."""
    one = 1 << FRACTION_BITS
    return ((one - fx) * (one - fy), (one - fx) * fy, fx * (one - fy),
            fx * fy)


def from_fixed(value, frac):
    return fp.from_fixed(value, frac)[0]


def feed(frame, regs, problem, npts=None):
    """Configuration and data FIFO contents for one problem.

    frame is an assembly.AssemblyInput with raw samples. Data words are
    (tag, word) pairs.
    """
    w = frame.grid_w
    h = frame.grid_h
    axis = problem_axis(problem)
    if npts is None:
        npts = match_count(frame.bins, w, h)

    # configuration words
    x_problem = axis == 0
    config = [
        fp.ZERO if frame.scene_cut else regs.lambda_t,
        regs.lambda_pt,
        regs.lambda_sal,
        regs.lambda_edge if x_problem else fp.ZERO,
        fp.ZERO if x_problem else regs.lambda_edge,
        regs.anchor,
        from_fixed(npts, 0),
        from_fixed(w * h, 0),
        fp.ZERO,
        fp.ONE,
        from_fixed(2, 0),
        SEED_WORD,
        RING_WORD,
    ]

    recip_x = frame.grid_recip & 0xFFFF
    recip_y = (frame.grid_recip >> 16) & 0xFFFF
    saliency = np.asarray(frame.saliency, dtype=np.int64)
    edge = np.asarray(frame.edge, dtype=np.int64)
    entries = {}
    for k, coords, confidence in usable_entries(frame.bins, w, h):
        entries.setdefault(k, []).append((coords, confidence))

    data = []
    for k in range(w * h):
        column, row = divmod(k, h)
        down = row + 1 < h
        across = column + 1 < w
        s_raw = int(saliency[k])
        e_raw = int(edge[k])
        square_s = from_fixed(s_raw * s_raw, 2 * MAP_FRAC)
        edge_present = down if x_problem else across
        header = [
            square_s if down else fp.ZERO,
            square_s if across else fp.ZERO,
            from_fixed(e_raw * e_raw, 2 * MAP_FRAC) if edge_present
            else fp.ZERO,
            fp.ZERO if frame.previous_words is None
            else from_fixed(signed32(frame.previous_words[k]), WARP_FRAC),
        ]

        # match records
        records = []
        for coords, confidence in entries.get(k, []):
            source_x, source_y, target_x, target_y = coords
            fx = cell_fraction(source_x, recip_x, column)
            fy = cell_fraction(source_y, recip_y, row)
            scale = s_raw * confidence
            source = (source_x, source_y)[axis]
            target = (target_x, target_y)[axis]
            records.append(
                [from_fixed(scale * beta, WEIGHT_FRAC)
                 for beta in bilinear_weights(fx, fy)]
                + [from_fixed(scale * (target - source), TARGET_FRAC)])
        if not records:
            records = [[fp.ZERO] * 5]
        tag = len(records) - 1
        data += [(tag, word) for word in header]
        for record in records:
            data += [(tag, word) for word in record]
    data.append((TAG_END, fp.ZERO))
    return config, data


def signed32(word):
    word = int(word) & 0xFFFF_FFFF
    return word - (1 << 32) if word >> 31 else word


def run_problem(frame, regs, problem, program=None, npts=None, rng=None):
    """Feed one problem to a core and run the program. Returns a RunResult."""
    if program is None:
        program = load_program(default_program_path())
    config, data = feed(frame, regs, problem, npts)
    core = AssemblyCore(program, rng=rng)
    return core.run(frame.grid_h, config, data)


def record_words(record):
    """The 192-bit AMV_ASM_COL value of a six-word record."""
    value = 0
    for index, word in enumerate(record):
        value |= word << (32 * index)
    return value


def run_program(program, grid_h, config, data):
    """Run a program image on FIFO contents given as (word, tag) pairs.

    Returns (records, overflow).
    """
    core = AssemblyCore(program)
    result = core.run(grid_h, config, [(tag, word) for word, tag in data])
    return result.records, result.overflow


# Stimulus files


def write_case(folder, name, frame, regs, problem, program=None):
    """Feeder inputs, FIFO streams and expected records of one problem.

    Files, one value a line in hex after a // header line:
    NAME.bins (256-bit bin words), NAME.maps ({edge, saliency} 32 bits),
    NAME.warp (previous warp words, zero when absent), NAME.cfg (solver
    words), NAME.data ({tag, word}, 35 bits), NAME.exp (192-bit
    AMV_ASM_COL records) and NAME.meta (h, word counts, overflow, in decimal).
    """
    folder = Path(folder)
    folder.mkdir(parents=True, exist_ok=True)
    if program is None:
        program = load_program(default_program_path())
    config, data = feed(frame, regs, problem)
    result = AssemblyCore(program).run(frame.grid_h, config, data)
    previous = (np.zeros(frame.vertices, dtype=np.int64)
                if frame.previous_words is None else frame.previous_words)

    def write(suffix, header, lines):
        path = folder / f"{name}.{suffix}"
        path.write_text(f"// {header}\n" + "".join(f"{line}\n"
                                                   for line in lines))

    write("bins", "bin word per vertex, column-major",
          (f"{word:064x}" for word in frame.bins))
    write("maps", "edge[31:16] saliency[15:0] per vertex",
          (f"{int(e) << 16 | int(s):08x}"
           for s, e in zip(frame.saliency, frame.edge)))
    write("warp", "previous warp word per vertex",
          (f"{int(word) & 0xFFFF_FFFF:08x}" for word in previous))
    write("cfg", "configuration words", (f"{word:08x}" for word in config))
    write("data", "tag[34:32] word[31:0]",
          (f"{tag << DATA_TAG_LSB | word:09x}" for tag, word in data))
    write("exp", "rhs off_h1 off_h off_hm1 off_1 diag",
          (f"{record_words(record):048x}" for record in result.records))
    (folder / f"{name}.meta").write_text(
        f"{frame.grid_h} {len(config)} {len(data)} {len(result.records)} "
        f"{int(result.overflow)}\n")
    return result


def gen_asm_vectors(seed, path, grid_w=8, grid_h=6, fill=0.7, problems=(0, 1)):
    """Random frames through the feeder and the program, one case a problem."""
    rng = np.random.default_rng(seed)
    step_x = float(rng.uniform(6.0, 12.0))
    step_y = float(rng.uniform(6.0, 12.0))
    frame = random_input(rng, grid_w, grid_h, fill, step_x, step_y)
    regs = FrameRegisters(grid_recip=frame.grid_recip)
    results = {}
    for problem in problems:
        name = f"problem{problem}"
        results[name] = write_case(path, name, frame, regs, problem)
        print(f"{name}: {len(results[name].records)} records")
    return results


def random_input(rng, grid_w, grid_h, fill, step_x, step_y):
    """A frame of random matches, maps and previous warp."""
    n = grid_w * grid_h
    bins = [0] * n
    for column in range(grid_w - 1):
        for row in range(grid_h - 1):
            if rng.random() >= fill:
                continue
            matches = []
            for _ in range(int(rng.integers(1, ENTRIES + 1))):
                sx = int((column + rng.random()) * step_x * 4)
                sy = int((row + rng.random()) * step_y * 4)
                tx = int(np.clip(sx + rng.integers(-80, 80), 0, 0x3FFF))
                ty = int(np.clip(sy + rng.integers(-12, 12), 0, 0x3FFF))
                matches.append((sx, sy, tx, ty, int(rng.integers(1, 256))))
            bins[column * grid_h + row] = encode_bin(matches)
    return AssemblyInput(
        grid_w=grid_w, grid_h=grid_h,
        grid_recip=grid_recip_word(step_x, step_y), bins=bins,
        saliency=rng.integers(0, 1 << MAP_FRAC, n),
        edge=rng.integers(0, 1 << MAP_FRAC, n),
        previous_words=rng.integers(-20000, 20000, n) & 0xFFFF_FFFF)
