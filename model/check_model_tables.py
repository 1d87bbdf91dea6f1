#!/usr/bin/env python3
# ============================================================================
# check_model_tables.py : model tables against the RTL packages
# ============================================================================

import re
import sys

# (C array in model/bng_tables.c, package file, SV localparam)
PAIRS = (
    ("bng_reliability", "rtl/bng_tables_pkg.sv", "RELIABILITY_512"),
    ("bng_subblock_pattern", "rtl/bng_tables_pkg.sv", "SUBBLOCK_PERM"),
    ("bng_il_pattern", "rtl/bng_tables_pkg.sv", "IIL_PATTERN_MAX"),
    ("bng_crc_xm", "rtl/bng_crc_tables_pkg.sv", "CRC_XM"),
    ("bng_crc_seed", "rtl/bng_crc_tables_pkg.sv", "CRC_SEED"),
)


def number(token):
    token = token.strip().replace("_", "")
    match = re.fullmatch(r"(?:\d+)?'([hdb])([0-9a-fA-F]+)", token)
    if match:
        return int(match.group(2), {"h": 16, "d": 10, "b": 2}[match.group(1)])
    return int(token, 0)


def array_body(text, pattern):
    match = re.search(pattern + r"\s*=\s*'?\{(.*?)\}\s*;", text, re.S)
    if not match:
        return None
    body = re.sub(r"//[^\n]*", "", match.group(1))
    return [number(item) for item in body.split(",") if item.strip()]


def main():
    with open("model/bng_tables.c") as handle:
        model_text = handle.read()
    failures = 0
    for c_name, package, sv_name in PAIRS:
        try:
            with open(package) as handle:
                rtl_text = handle.read()
        except OSError:
            print(f"check_model_tables: FAIL, {package} not found")
            failures += 1
            continue
        model = array_body(model_text, rf"\b{c_name}\[\d+\]")
        rtl = array_body(rtl_text, rf"\b{sv_name}\s*\[[^\]]*\]")
        if model is None or rtl is None:
            print(f"check_model_tables: FAIL, cannot parse {c_name if model is None else sv_name}")
            failures += 1
            continue
        if model != rtl:
            first = next((i for i, (m, r) in enumerate(zip(model, rtl)) if m != r), min(len(model), len(rtl)))
            print(f"check_model_tables: FAIL, {sv_name} differs from {c_name} at entry {first} "
                  f"({len(rtl)} and {len(model)} entries)")
            failures += 1
            continue
        print(f"check_model_tables: {sv_name:<16} {len(rtl):4d} entries equal to {c_name}")
    print(f"check_model_tables: {'FAIL' if failures else 'PASS'}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
