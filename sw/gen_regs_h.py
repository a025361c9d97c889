#!/usr/bin/env python3
# ============================================================================
# gen_regs_h.py : C register header from the RTL includes
# ============================================================================
import re
import sys

SOURCE = "rtl/include/nvu_regs.vh"
PHASES = "rtl/include/nvu_params.vh"
PATTERN = re.compile(r"localparam\s+(?:\[[^\]]+\]\s+|integer\s+)?(NVU_\w+)\s*=\s*([^;]+);")


def c_value(text):
    text = text.strip().replace("_", "") if "'h" in text else text.strip()
    match = re.fullmatch(r"\d*'h([0-9A-Fa-f]+)", text)
    if match:
        return f"0x{int(match.group(1), 16):X}u"
    match = re.fullmatch(r"\d*'d(\d+)", text)
    if match:
        return f"{int(match.group(1))}u"
    if re.fullmatch(r"\d+", text):
        return f"{text}u"
    return "(" + re.sub(r"\b(NVU_\w+)\b", r"\1", text) + ")"


def main():
    lines = [
        "/* ==========================================================================",
        " * nvu_regs.h : NVU-1 register offsets and fields",
        " * ==========================================================================",
        " * Generated from rtl/include/nvu_regs.vh and the NVU_PH_ phase codes of",
        " * rtl/include/nvu_params.vh by sw/gen_regs_h.py, do not edit. */",
        "#ifndef NVU_REGS_H",
        "#define NVU_REGS_H",
        "",
    ]
    for name, value in PATTERN.findall(open(SOURCE).read()):
        lines.append(f"#define {name:<24s} {c_value(value)}")

    # STATUS.PHASE values
    lines.append("")
    for name, value in PATTERN.findall(open(PHASES).read()):
        if name.startswith("NVU_PH_"):
            lines.append(f"#define {name:<24s} {c_value(value)}")
    lines += ["", "#endif"]
    text = "\n".join(lines) + "\n"
    if len(sys.argv) > 1 and sys.argv[1] == "--check":
        if open("sw/nvu_regs.h").read() != text:
            sys.exit("sw/nvu_regs.h is out of date: run python3 sw/gen_regs_h.py")
        return
    open("sw/nvu_regs.h", "w").write(text)


if __name__ == "__main__":
    main()
