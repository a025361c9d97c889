# ============================================================================
# regs.py : register map model and APB log replay
# ============================================================================
"""Usage: python3 -m nvu_model.regs <test output folder>"""

import sys
from dataclasses import dataclass

# ----------------------------------------------------------------------------
# Register map
# ----------------------------------------------------------------------------

RO, RW, WO, W1C, CMD = "RO", "RW", "WO", "W1C", "CMD"


@dataclass
class Register:
    offset: int
    name: str
    access: str
    reset: int = 0
    mask: int = 0           # writable bits of RW, defined bits of RO and W1C
    shadow: bool = False
    table: bool = False
    exact: bool = True      # read value follows from the writes alone


def build_map():
    regs = [
        Register(0x000, "ID", RO, 0x4E565531),
        Register(0x004, "VERSION", RO, 0x00010000),
        Register(0x008, "CTRL", CMD, 0, 0x1F),
        Register(0x00C, "HOLD", RW, 0, 0x1),
        Register(0x010, "STATUS", RO, 0, 0xFF, exact=False),
        Register(0x014, "IRQ_PEND", W1C, 0, 0x3FFFF, exact=False),
        Register(0x018, "IRQ_EN", RW, 0, 0x3FFFF),
        Register(0x01C, "ERR", W1C, 0, 0x7F, exact=False),
        Register(0x020, "SYS_TIME_LO", RO, 0, 0xFFFFFFFF, exact=False),
        Register(0x024, "SYS_TIME_HI", RO, 0, 0xFF, exact=False),
    ]
    shadowed = [
        (0x040, "MODE", 0, 0x1FF),
        (0x044, "PSR", 64, 0x1FFF),
        (0x048, "DX_TIME_LO", 0, 0xFFFFFF80),
        (0x04C, "DX_TIME_HI", 0, 0xFF),
        (0x050, "ANT_DLY", 0, 0xFFFFFFFF),
        (0x054, "PTO", 0, 0xFFFFFFFF),
        (0x058, "SFDTO", 0, 0xFFFFFFFF),
        (0x05C, "FTO", 0, 0xFFFFFFFF),
        (0x060, "NCO_INIT", 0, 0xFFFFFF),
        (0x064, "AGC_CFG", 0x18571000, 0x7F7F1F01),
        (0x068, "DC_CFG", 0x8, 0xF),
        (0x06C, "ACQ_CFG", 0x4008, 0xFF1F),
        (0x070, "CIR_CFG", 0x20, 0xF1FF),
        (0x074, "FP_CFG", 0x4030, 0xFFFF),
        (0x078, "STS_CFG", 0x00A020F0, 0xFFFFFF),
        (0x07C, "STS_FRAME", 0, 0xFFFFFFFF),
        (0x080, "TX_LEN", 0, 0x3FF),
        (0x08C, "DET_CFG", 0, 0xFFFF),
    ]
    for offset, name, reset, mask in shadowed:
        regs.append(Register(offset, name, RW, reset, mask, shadow=True))

    # fields defined with their units, so only unwritten ones are checked
    regs.append(Register(0x084, "CFO_CFG", RW, 0, 0xFFFFFFFF, shadow=True, exact=False))
    regs.append(Register(0x088, "SFD_CFG", RW, 0, 0xFFFFFFFF, shadow=True, exact=False))

    for i in range(4):
        regs.append(Register(0x0C0 + 4 * i, f"STS_KEY{i}", WO, 0, 0xFFFFFFFF, table=True))
        regs.append(Register(0x0D0 + 4 * i, f"STS_IV{i}", WO, 0, 0xFFFFFFFF, table=True))
    for i in range(8):
        regs.append(Register(0x0E0 + 4 * i, f"CODE{i}", RW, 0, 0xFFFFFFFF, table=True))
    regs.append(Register(0x100, "SFD_TABLE", RW, 0, 0xFFFFFFFF, table=True))
    for offset in range(0x140, 0x1B0, 4):
        regs.append(Register(offset, f"RES_{offset:03X}", RO, 0, 0, exact=False))
    return {reg.offset: reg for reg in regs}


REGISTERS = build_map()
TX_BUF = (0x1000, 0x1400)
RX_BUF = (0x1400, 0x1800)
CIR = (0x2000, 0x4000)
CIR_WAIT_MAX = 4
PSR_RANGE = (32, 4096)
M_RANGE = (4, 16)
STATUS_DIRTY = 6
CTRL_TX_START = 0
CTRL_RX_START = 1
CTRL_COMMIT = 4


def inside(addr, window):
    return window[0] <= addr < window[1]


def is_mapped(addr):
    if addr & 3:
        return False
    return addr in REGISTERS or any(inside(addr, w) for w in (TX_BUF, RX_BUF, CIR))


def expect_error(write, addr, data, strb):
    """PSLVERR of one access."""
    if not is_mapped(addr):
        return True
    if not write:
        return False
    if strb != 0xF:
        return True
    if inside(addr, RX_BUF) or inside(addr, CIR):
        return True
    if inside(addr, TX_BUF):
        return False
    if REGISTERS[addr].access == RO:
        return True
    if addr == 0x044 and not PSR_RANGE[0] <= (data & 0x1FFF) <= PSR_RANGE[1]:
        return True
    if addr == 0x06C and not M_RANGE[0] <= (data & 0x1F) <= M_RANGE[1]:
        return True
    if addr == 0x008 and data >> CTRL_TX_START & 1 and data >> CTRL_RX_START & 1:
        return True
    return False


def expect_waits(addr):
    if inside(addr, TX_BUF) or inside(addr, RX_BUF):
        return (1, 1)
    if inside(addr, CIR):
        return (1, CIR_WAIT_MAX)
    return (0, 0)


# ----------------------------------------------------------------------------
# Replay of the APB log
# ----------------------------------------------------------------------------

class RegisterModel:
    def __init__(self):
        self.reset()
        self.errors = []
        self.checked = 0

    def reset(self):
        self.value = {a: r.reset for a, r in REGISTERS.items() if r.access == RW}
        self.dirty = False
        self.buffer = {}
        self.held = True

    def fail(self, text):
        self.errors.append(text)

    def expect(self, what, expected, seen):
        self.checked += 1
        if expected != seen:
            self.fail(f"{what}: expected {expected:#x}, seen {seen:#x}")

    def access(self, cycle, write, addr, data, strb, err, waits, busy):
        where = f"cycle {cycle} {'write' if write else 'read'} {addr:#06x}"
        self.expect(f"{where} pslverr", int(expect_error(write, addr, data, strb)), err)
        if err:
            self.held = False
            return
        low, high = expect_waits(addr)
        if not self.held:
            self.checked += 1
            if not low <= waits <= high:
                self.fail(f"{where} wait states: expected {low} to {high}, seen {waits}")
        self.held = False

        if inside(addr, TX_BUF):
            word = (addr - TX_BUF[0]) >> 2
            if write and not busy:
                self.buffer[word] = data
            elif not write and busy:
                self.expect(f"{where} TX buffer while busy", 0, data)
            elif not write and word in self.buffer:
                self.expect(f"{where} TX buffer", self.buffer[word], data)
            return
        if inside(addr, RX_BUF) or inside(addr, CIR):
            return

        reg = REGISTERS[addr]
        if write:
            if reg.access == RW and not (reg.table and busy):
                self.value[addr] = data & reg.mask
                self.dirty |= reg.shadow
            elif reg.access == CMD and data >> CTRL_COMMIT & 1:
                self.dirty = False
            return

        if reg.access == RW:
            if reg.exact:
                self.expect(f"{where} {reg.name}", self.value[addr], data)
            else:
                self.expect(f"{where} {reg.name} unwritten bits", 0, data & ~self.value[addr])
        elif reg.access in (WO, CMD):
            self.expect(f"{where} {reg.name}", 0, data)
        elif reg.exact:
            self.expect(f"{where} {reg.name}", reg.reset, data)
        if reg.access in (RO, W1C) and reg.mask:
            self.expect(f"{where} {reg.name} unlisted bits", 0, data & ~reg.mask)
        if reg.name == "STATUS":
            self.expect(f"{where} STATUS.DIRTY", int(self.dirty), data >> STATUS_DIRTY & 1)


def replay(path):
    model = RegisterModel()
    count = 0
    complete = False
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "R":
                model.reset()
            elif fields[0] == "END":
                complete = True
            elif fields[0] == "apb":
                cycle = int(fields[1])
                write = fields[2] == "wr"
                addr = int(fields[3], 16)
                data = int(fields[4], 16)
                strb = int(fields[5], 16)
                err, waits, busy = (int(v) for v in fields[6:9])
                model.access(cycle, write, addr, data, strb, err, waits, busy)
                count += 1
    if not complete:
        model.fail("log incomplete, no END line")
    if count == 0:
        model.fail("no APB access in the log")
    return model, count


def main(argv):
    if len(argv) != 2:
        raise SystemExit(__doc__)
    model, count = replay(f"{argv[1]}/ports.txt")
    for text in model.errors[:40]:
        print(f"regs: {text}")
    print(f"regs: {count} accesses, {model.checked} checks, {len(model.errors)} failed")
    return 1 if model.errors else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
