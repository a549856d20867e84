import toplib as t

SHADOW_WORD = t.banks.SHADOW_BASE + 4 * t.banks.GAIN_OFS


def prepare(work):
    s = t.Script()
    s("apb_back_to_back 1")
    s.reg_read(t.ID, t.ID_VALUE)
    s.reg_write(t.CRC_EXPECTED, 0x1234_5678)
    s.reg_read(t.CRC_EXPECTED, 0x1234_5678)
    s.reg_write(t.IRQ_ENABLE, 0x1FF)
    s.reg_write(t.CRC_EXPECTED, 0x8765_4321)
    s.reg_read(t.IRQ_ENABLE, 0x1FF)
    s.reg_read(t.CRC_EXPECTED, 0x8765_4321)
    s(f"apb_write {SHADOW_WORD:05x} 0000abcd")
    s(f"apb_write {SHADOW_WORD + 4:05x} 00001234")
    s(f"apb_read {SHADOW_WORD:05x} 0000abcd")
    s(f"apb_read {SHADOW_WORD + 4:05x} 00001234")
    s(f"apb_expect_error {t.ID:05x} 00000000")
    s.reg_read(t.ID, t.ID_VALUE)
    s.write(work / "script.txt")


if __name__ == "__main__":
    raise SystemExit(t.main(prepare, lambda work: 0))
