#!/usr/bin/env python3
# ============================================================================
# check_tables.py : package tables against py3gpp and the model
# ============================================================================

import argparse
import importlib
import random
import re
import sys

CRC_BITS = 24
CRC_POLY = 0x1B2B117
CRC_CHECK_SIZES = (12, 13, 40, 64, 99, 100, 139, 140)
CRC_CHECK_PAYLOADS = 4

# Arrays of model/bng_tables.c and the package tables they must equal
MODEL_ARRAYS = (
    ("bng_reliability", "RELIABILITY_512"),
    ("bng_subblock_pattern", "SUBBLOCK_PERM"),
    ("bng_il_pattern", "IIL_PATTERN_MAX"),
    ("bng_crc_xm", "CRC_XM"),
    ("bng_crc_seed", "CRC_SEED"),
)

# ----------------------------------------------------------------------------
# Package parsing
# ----------------------------------------------------------------------------

SIZE_RE = re.compile(r"localparam\s+int\s+unsigned\s+(\w+)\s*=\s*(\d+)\s*;")
TABLE_RE = re.compile(
    r"localparam\s+logic\s*\[([^\]]+)-1:0\]\s*(\w+)\s*\[(\w+)\]\s*=\s*'\{(.*?)\}\s*;",
    re.S)
ITEM_RE = re.compile(r"^(?:(\d+)'([dhb])([0-9a-fA-F_]+)|(\d+))$")


class TableError(Exception):
    pass


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def parse_item(item, width):
    match = ITEM_RE.match(item)
    if not match:
        raise TableError(f"unparsed entry '{item}'")
    if match.group(4) is not None:
        value = int(match.group(4))
    else:
        if int(match.group(1)) != width:
            raise TableError(f"entry '{item}' is not {width} bits wide")
        base = {"d": 10, "h": 16, "b": 2}[match.group(2)]
        value = int(match.group(3).replace("_", ""), base)
    if value >> width:
        raise TableError(f"entry '{item}' does not fit {width} bits")
    return value


def parse_package(path):
    with open(path, encoding="ascii") as source:
        text = strip_comments(source.read())
    sizes = {name: int(value) for name, value in SIZE_RE.findall(text)}
    tables = {}
    for width_name, name, size_name, body in TABLE_RE.findall(text):
        try:
            width = sizes[width_name]
            size = sizes[size_name]
        except KeyError as missing:
            raise TableError(f"{path}: {name}: size {missing} not found")
        items = [item.strip() for item in body.split(",")]
        try:
            values = [parse_item(item, width) for item in items]
        except TableError as error:
            raise TableError(f"{path}: {name}: {error}")
        if len(values) != size:
            raise TableError(
                f"{path}: {name}: {len(values)} entries, declared {size}")
        tables[name] = values
    return tables


def table(tables, name):
    if name not in tables:
        raise TableError(f"table {name} not found")
    return tables[name]


# ----------------------------------------------------------------------------
# Independent CRC24C
# ----------------------------------------------------------------------------

def crc_register(bits):
    # Bit-serial divider, first bit highest power. Returns bit b as x^b.
    register = 0
    for bit in bits:
        feedback = ((register >> (CRC_BITS - 1)) & 1) ^ bit
        register = (register << 1) & ((1 << CRC_BITS) - 1)
        if feedback:
            register ^= CRC_POLY & ((1 << CRC_BITS) - 1)
    return register


def power_mod(m):
    # Long division of x^m by g(x)
    remainder = 1 << m
    for shift in range(m - CRC_BITS, -1, -1):
        if remainder >> (shift + CRC_BITS) & 1:
            remainder ^= CRC_POLY << shift
    return remainder


# ----------------------------------------------------------------------------
# Comparison
# ----------------------------------------------------------------------------

class Report:
    def __init__(self):
        self.failed = False

    def compare(self, label, got, expected):
        mismatches = 0
        if len(got) != len(expected):
            print(f"  {label}: {len(got)} entries, reference has "
                  f"{len(expected)}")
            mismatches += 1
        for index, (value, reference) in enumerate(zip(got, expected)):
            if value != reference:
                if mismatches < 10:
                    print(f"  {label}[{index}] = {value}, reference "
                          f"{reference}")
                mismatches += 1
        return len(expected), mismatches

    def line(self, name, compared, mismatches, against):
        status = "ok" if mismatches == 0 else "FAIL"
        print(f"{name:<16} {compared:6d} compared {mismatches:4d} mismatched "
              f"{status:<4}  against {against}")
        if mismatches or compared == 0:
            self.failed = True


def check_reliability(report, py3gpp_helper, values):
    reference = [int(v) for v in py3gpp_helper.frozen_pos_table if v < 512]
    ranking = py3gpp_helper.generate_5g_ranking(0, 512, sort=False)[0]
    total = [0, 0]
    for label, expected in (("table", reference),
                            ("ranking", [int(v) for v in ranking])):
        counts = report.compare(f"RELIABILITY_512 vs {label}", values,
                                expected)
        total = [total[0] + counts[0], total[1] + counts[1]]
    report.line("RELIABILITY_512", *total,
                "frozen_pos_table and generate_5g_ranking(0, 512)")


def check_subblock(report, rate_match, values):
    import numpy as np
    reference = [int(v) for v in rate_match.subblock_interleaving(
        np.arange(32))]
    compared, mismatches = report.compare("SUBBLOCK_PERM", values, reference)

    # Whole interleaver at every mother code size
    for n in (32, 64, 128, 256, 512):
        block = n // 32
        expected = [int(v) for v in rate_match.nrRateMatchPolar(
            np.arange(n), 0, n)]
        mapped = [values[k // block] * block + k % block for k in range(n)]
        counts = report.compare(f"sub-block N={n}", mapped, expected)
        compared += counts[0]
        mismatches += counts[1]
    report.line("SUBBLOCK_PERM", compared, mismatches,
                "subblock_interleaving and nrRateMatchPolar, N = 32 to 512")


def check_iil(report, py3gpp_helper, values):
    reference = [int(v) for v in py3gpp_helper.polar_precode_interleave(164)]
    compared, mismatches = report.compare("IIL_PATTERN_MAX", values, reference)

    # Pattern for every K follows from the 164-entry one
    for k in range(1, 165):
        expected = [int(v) for v in py3gpp_helper.polar_precode_interleave(k)]
        derived = [v - (164 - k) for v in values if v >= 164 - k]
        counts = report.compare(f"interleaver K={k}", derived, expected)
        compared += counts[0]
        mismatches += counts[1]
    report.line("IIL_PATTERN_MAX", compared, mismatches,
                "polar_precode_interleave, K = 1 to 164")


def check_crc(report, crc_encode, xm, seed):
    import numpy as np

    # Columns against long division and the bit-serial divider
    by_division = [power_mod(m) for m in range(len(xm))]
    by_divider = [1 << m if m < CRC_BITS else
                  crc_register([1] + [0] * (m - CRC_BITS))
                  for m in range(len(xm))]
    compared, mismatches = report.compare("CRC_XM", xm, by_division)
    counts = report.compare("CRC_XM vs divider", xm, by_divider)
    report.line("CRC_XM", compared + counts[0], mismatches + counts[1],
                "long division and a bit-serial divider")

    # Seeds against the divider over 24 ones and A zeros
    expected = [crc_register([1] * CRC_BITS + [0] * a)
                for a in range(len(seed))]
    compared, mismatches = report.compare("CRC_SEED", seed, expected)

    # Seed xor payload columns against nrCRCEncode
    rng = random.Random(7)
    for a in CRC_CHECK_SIZES:
        for trial in range(CRC_CHECK_PAYLOADS):
            payload = [rng.randint(0, 1) for _ in range(a)]
            if trial == 0:
                payload = [0] * a
            syndrome = seed[a]
            for i, bit in enumerate(payload):
                if bit:
                    syndrome ^= xm[a + CRC_BITS - 1 - i]
            block = np.array([1] * CRC_BITS + payload)
            coded = crc_encode(block, "24C").flatten()
            parity = [int(v) for v in coded[-CRC_BITS:]]
            reference = sum(p << (CRC_BITS - 1 - i)
                            for i, p in enumerate(parity))
            counts = report.compare(f"CRC A={a} trial {trial}", [syndrome],
                                    [reference])
            compared += counts[0]
            mismatches += counts[1]
    report.line("CRC_SEED", compared, mismatches,
                "a bit-serial divider and nrCRCEncode '24C'")


def check_model(report, path, tables):
    with open(path, encoding="ascii") as source:
        text = strip_comments(source.read())
    for c_name, sv_name in MODEL_ARRAYS:
        match = re.search(rf"\b{c_name}\[\d+\]\s*=\s*\{{(.*?)\}}\s*;", text, re.S)
        if not match:
            raise TableError(f"{path}: array {c_name} not found")
        values = [int(item, 0) for item in match.group(1).split(",") if item.strip()]
        report.line(sv_name, *report.compare(f"{sv_name} vs {c_name}", values, table(tables, sv_name)),
                    f"{c_name} of {path}")


def main():
    parser = argparse.ArgumentParser(
        description="Compare the package constant tables with py3gpp, or with the model's tables.")
    parser.add_argument("--tables", default="rtl/bng_tables_pkg.sv")
    parser.add_argument("--crc-tables", default="rtl/bng_crc_tables_pkg.sv")
    parser.add_argument("--model", help="the model's table file, compared in place of py3gpp")
    args = parser.parse_args()

    report = Report()
    try:
        tables = {**parse_package(args.tables), **parse_package(args.crc_tables)}
        if args.model:
            check_model(report, args.model, tables)
            return verdict(report)
        reliability = table(tables, "RELIABILITY_512")
        subblock = table(tables, "SUBBLOCK_PERM")
        iil = table(tables, "IIL_PATTERN_MAX")
        xm = table(tables, "CRC_XM")
        seed = table(tables, "CRC_SEED")
    except (OSError, ValueError, TableError) as error:
        print(f"check_tables: {error}")
        return 1

    try:
        py3gpp_helper = importlib.import_module("py3gpp.helper")
        rate_match = importlib.import_module("py3gpp.nrRateMatchPolar")
        crc_encode = importlib.import_module("py3gpp.nrCRCEncode").nrCRCEncode
    except ImportError as error:
        print(f"check_tables: cannot import py3gpp: {error}")
        return 1

    check_reliability(report, py3gpp_helper, reliability)
    check_subblock(report, rate_match, subblock)
    check_iil(report, py3gpp_helper, iil)
    check_crc(report, crc_encode, xm, seed)
    return verdict(report)


def verdict(report):
    print(f"check_tables: {'FAIL' if report.failed else 'PASS'}")
    return 1 if report.failed else 0


if __name__ == "__main__":
    sys.exit(main())
