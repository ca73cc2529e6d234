"""Register map parsed from the include file"""

from amv_model import regs


def test_literals():
    assert regs.parse_number("16'h0100") == 0x100
    assert regs.parse_number("32'h414D_5601") == 0x414D5601
    assert regs.parse_number("31") == 31
    assert regs.parse_number("4'b1010") == 10


def test_known_values():
    assert regs.AMV_REG_ID == 0x0000
    assert regs.AMV_ID_VALUE == 0x414D5601
    assert regs.AMV_REG_SHADOW_FIRST == 0x100
    assert regs.AMV_PROG_BASE == 0x1000


def test_map_is_consistent():
    offsets = regs.registers()
    print(f"{len(offsets)} registers")
    assert len(offsets) > 50

    # every register is word aligned below the program window
    for name, offset in offsets.items():
        assert offset % 4 == 0, name
        assert offset < regs.AMV_PROG_BASE, name

    # one address a register, except the shadow block's first and last markers
    by_offset = {}
    for name, offset in offsets.items():
        if name in ("SHADOW_FIRST", "SHADOW_LAST"):
            continue
        assert offset not in by_offset, f"{name} and {by_offset.get(offset)}"
        by_offset[offset] = name

    shadow = [offset for offset in by_offset
              if regs.AMV_REG_SHADOW_FIRST <= offset <= regs.AMV_REG_SHADOW_LAST]
    words = (regs.AMV_REG_SHADOW_LAST - regs.AMV_REG_SHADOW_FIRST) // 4 + 1
    assert words == regs.AMV_SHADOW_WORDS
    assert len(shadow) <= words


def test_interrupt_bits_fit():
    bits = [value for name, value in regs.PARAMS.items()
            if name.startswith("AMV_IRQ_") and name.endswith("_BIT")]
    assert len(bits) == len(set(bits)) == regs.AMV_IRQ_W
    assert max(bits) == regs.AMV_IRQ_W - 1
