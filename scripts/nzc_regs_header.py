#!/usr/bin/env python3
"""Generate include/nzc_regs.h (or, with --rst, the register tables) from rtl/regs/nzc_regs_map.yaml."""

import argparse
import pathlib

import yaml

ROOT = pathlib.Path(__file__).resolve().parent.parent
MAP = ROOT / "rtl" / "regs" / "nzc_regs_map.yaml"
HEADER = ROOT / "include" / "nzc_regs.h"
ACCESS = ["ro", "rw", "wo", "w1c", "sh", "cmd", "ctx"]


def bit_range(bits):
    high, _, low = str(bits).partition(":")
    return int(high), int(low or high)


def field_mask(fields):
    mask = 0
    for field in fields or [{"bits": "31:0"}]:
        high, low = bit_range(field["bits"])
        mask |= ((1 << (high - low + 1)) - 1) << low
    return mask


def context_registers(spec):
    regs = []
    for bank_index, bank in enumerate(spec["banks"]):
        cond = spec.get("optional", {}).get(bank, "")
        for word in range(spec["words"]):
            for half, suffix in enumerate(["LO", "HI"]):
                regs.append({
                    "name": f"CTX_{bank}_W{word}_{suffix}",
                    "offset": spec["offset"] + bank_index * spec["bank_stride"] + word * 8 + half * 4,
                    "access": "ctx",
                    "reset": 0,
                    "cond": cond,
                })
    return regs


def header(desc):
    lines = [
        "/* Generated from rtl/regs/nzc_regs_map.yaml by scripts/nzc_regs_header.py; do not edit. */",
        "#ifndef NZC_REGS_H",
        "#define NZC_REGS_H",
        "",
    ]
    for index, name in enumerate(ACCESS):
        lines.append(f"#define NZC_ACCESS_{name.upper()} {index}u")
    lines += ["", "#define NZC_SCOPE_GLOBAL 0u", "#define NZC_SCOPE_CARRIER 1u", ""]
    window = desc["window"]
    lines.append(f"#define NZC_CARRIER_BASE(c) (0x{window['carrier_base']:04x}u + "
                 f"(unsigned)(c) * 0x{window['carrier_stride']:x}u)")
    lines.append("")
    table = []
    for scope, prefix in (("global", "NZC_"), ("carrier", "NZC_C_")):
        lines.append(f"/* {scope} registers */")
        for reg in desc[scope]:
            name = prefix + reg["name"]
            lines.append(f"#define {name} 0x{reg['offset']:03x}u")
            lines.append(f"#define {name}_RESET 0x{reg['reset']:08x}u")
            for field in reg.get("fields", []):
                high, low = bit_range(field["bits"])
                mask = ((1 << (high - low + 1)) - 1) << low
                lines.append(f"#define {name}_{field['name']}_SHIFT {low}u")
                lines.append(f"#define {name}_{field['name']}_MASK 0x{mask:08x}u")
            table.append((name, scope, reg["offset"], reg["access"], reg["reset"],
                          field_mask(reg.get("fields")), ""))
        lines.append("")
    ctx = desc["context"]
    lines.append("/* context store words, offsets in the carrier window */")
    for index, bank in enumerate(ctx["banks"]):
        lines.append(f"#define NZC_CTX_BANK_{bank} {index}u")
    lines.append(f"#define NZC_C_CTX(bank, word, half) (0x{ctx['offset']:03x}u + (bank) * "
                 f"0x{ctx['bank_stride']:x}u + (word) * 8u + (half) * 4u)")
    lines.append("/* fields: first word, number of words, shift and width within the 64-bit word */")
    for bank, fields in ctx.get("fields", {}).items():
        for field in fields:
            first, last = sorted(bit_range(field["word"]))
            high, low = bit_range(field["bits"])
            name = f"NZC_CTX_{bank}_{field['name']}"
            lines.append(f"#define {name}_WORD {first}u")
            if last != first:
                lines.append(f"#define {name}_WORDS {last - first + 1}u")
            lines.append(f"#define {name}_SHIFT {low}u")
            lines.append(f"#define {name}_WIDTH {high - low + 1}u")
    for reg in context_registers(ctx):
        table.append(("NZC_C_" + reg["name"], "carrier", reg["offset"], "ctx", 0, 0xFFFFFFFF,
                      reg["cond"]))
    lines.append("")
    lines.append("/* commands */")
    for name, code in desc["commands"].items():
        lines.append(f"#define NZC_CMD_{name} {code}u")
    mod = desc["modulation"]
    high, low = bit_range(mod["bits"])
    lines += [
        "",
        "/* modulation code checked by START, RETUNE and UPDATE */",
        f"#define NZC_MOD_WORD NZC_C_CTX(NZC_CTX_BANK_{mod['bank']}, {mod['word']}u, {mod['half']}u)",
        f"#define NZC_MOD_SHIFT {low}u",
        f"#define NZC_MOD_MASK 0x{((1 << (high - low + 1)) - 1) << low:08x}u",
        "",
        "/* X(name, scope, offset, access, reset, mask, build condition) */",
        "#define NZC_REGS_TABLE(X) \\",
    ]
    for name, scope, offset, access, reset, mask, cond in table:
        cond_name = f"NZC_COND_{cond}" if cond else "NZC_COND_ALWAYS"
        lines.append(f"  X({name}, NZC_SCOPE_{scope.upper()}, 0x{offset:03x}u, "
                     f"NZC_ACCESS_{access.upper()}, 0x{reset:08x}u, 0x{mask:08x}u, {cond_name}) \\")
    lines += ["", "#define NZC_COND_ALWAYS 0u", "#define NZC_COND_HAS_EQ 1u", "",
              "#endif", ""]
    return "\n".join(lines)


def rst(desc):
    out = []
    for scope in ("global", "carrier"):
        out += [f".. list-table:: {scope.capitalize()} registers", "   :header-rows: 1",
                "   :widths: 10 22 8 12 48", "", "   * - offset", "     - name", "     - access",
                "     - reset", "     - fields and meaning"]
        for reg in desc[scope]:
            fields = ", ".join(f"{f['name']} [{f['bits']}]" for f in reg.get("fields", []))
            text = reg["doc"] + (f" ({fields})" if fields else "")
            out += [f"   * - 0x{reg['offset']:03x}", f"     - {reg['name']}",
                    f"     - {reg['access'].upper()}", f"     - 0x{reg['reset']:08x}",
                    f"     - {text}"]
        out.append("")
    return "\n".join(out)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--rst", action="store_true", help="print the register tables instead")
    args = parser.parse_args()
    desc = yaml.safe_load(MAP.read_text())
    if args.rst:
        print(rst(desc))
    else:
        HEADER.parent.mkdir(exist_ok=True)
        HEADER.write_text(header(desc))


if __name__ == "__main__":
    main()
