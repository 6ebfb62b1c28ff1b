#!/usr/bin/env python3
# =============================================================================
# header_check.py
# Checks sw/shm_regs.h against the tables of doc/interface.rst
# =============================================================================

import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
DOC = ROOT / "doc" / "interface.rst"
HEADER = ROOT / "sw" / "shm_regs.h"

STOP_WORDS = {"in", "of", "to", "for", "when", "the", "a", "per", "after", "with", "on"}
ACCESS = {"RO": "SHM_ACCESS_RO", "RW": "SHM_ACCESS_RW", "W1C": "SHM_ACCESS_W1C"}

# Fields whose description starts with no name, keyed by (prefix, word, bits).
FIELD_NAMES = {("SHM_PBCH_REC", "1", "[7:5]"): "ABAR29_31"}

problems = []


def problem(msg):
    problems.append(msg)


# =============================================================================
# reStructuredText simple tables
# =============================================================================


def parse_tables(lines):
    """Yield (heading, preceding text, rows) for every simple table; each row
    is a list of cell strings, continuation lines are joined to the row above."""
    heading = ""
    text = []
    i = 0
    while i < len(lines):
        line = lines[i]
        if i + 1 < len(lines) and re.fullmatch(r"-{3,}", lines[i + 1].strip()):
            heading = line.strip()
            text = []
        if re.fullmatch(r"=+( +=+)+", line.strip()) and not line.startswith(" "):
            spans = [(m.start(), m.end()) for m in re.finditer(r"=+", line)]
            rows = []
            borders = 1
            i += 1
            while i < len(lines) and borders < 3:
                row = lines[i]
                if re.fullmatch(r"=+( +=+)+", row.strip()):
                    borders += 1
                elif row.strip():
                    cells = []
                    for k, (start, end) in enumerate(spans):
                        stop = spans[k + 1][0] if k + 1 < len(spans) else len(row)
                        cells.append(row[start:stop].strip())
                    if cells[0] == "" and rows:
                        for k, cell in enumerate(cells):
                            if cell:
                                rows[-1][k] = (rows[-1][k] + " " + cell).strip()
                    else:
                        rows.append(cells)
                i += 1
            yield heading, " ".join(text), rows[1:] if rows else []
            text = []
            continue
        text.append(line)
        i += 1


# =============================================================================
# Names and fields
# =============================================================================


def field_name(text):
    """NAME from "NAME, ..." or "NAME (...)", else the leading words of the text
    up to a comma, colon, semicolon, bracket or the end of a sentence."""
    match = re.match(r"([A-Z][A-Z0-9_]*)\s*(,|\(|$)", text)
    if match:
        return match.group(1)
    words = []
    for word in re.split(r"\s+", re.split(r"[,:;(]|\.(?:\s|$)", text)[0].strip()):
        if word.lower() in STOP_WORDS or re.fullmatch(r"[A-Za-z]?\d+", word):
            break
        words.append(re.sub(r"[^A-Za-z0-9]", "", word).upper())
    return "_".join(w for w in words if w)


def bit_fields(text):
    """List of (high, low, description) from "[h:l] text, [b] text; ..."."""
    fields = []
    for match in re.finditer(r"\[(\d+)(?::(\d+))?\]\s*([^\[;]*)", text):
        high = int(match.group(1))
        low = int(match.group(2)) if match.group(2) else high
        fields.append((high, low, match.group(3).strip().rstrip(",").strip()))
    return fields


def mask(high, low):
    return ((1 << (high - low + 1)) - 1) << low


# =============================================================================
# Header
# =============================================================================


def read_header():
    defines = {}
    for line in HEADER.read_text().splitlines():
        match = re.match(r"#define\s+(\w+)\s+(.+?)\s*$", line)
        if match and "(" not in match.group(1):
            defines[match.group(1)] = match.group(2)
    return defines


DEFINES = read_header()
USED = set()


def value(name):
    if name not in DEFINES:
        return None
    text = DEFINES[name]
    USED.add(name)
    if text in DEFINES:
        return text
    match = re.fullmatch(r"(0x[0-9A-Fa-f]+|\d+)u?", text)
    return int(match.group(1), 0) if match else text


def expect(name, wanted):
    seen = value(name)
    if seen is None:
        problem(f"{name} missing, expected {wanted!r}")
    elif seen != wanted:
        problem(f"{name} is {seen!r}, expected {wanted!r}")


# =============================================================================
# Checks
# =============================================================================


def check_registers(heading, text, rows):
    match = re.search(r"at (0x[0-9A-F]+) \+ (0x[0-9A-F]+) (r|e)\b", text)
    if match:
        block = "SHM_RING" if match.group(3) == "r" else "SHM_ENG"
        expect(f"{block}_BLOCK", int(match.group(1), 16))
        expect(f"{block}_STRIDE", int(match.group(2), 16))
    for row in rows:
        if len(row) != 5 or not re.fullmatch(r"\+?0x[0-9A-F]+", row[0]) or row[2] not in ACCESS:
            problem(f"{heading}: unparsed register row {row}")
            continue
        offset, name, access, reset, fields = row
        expect(f"SHM_REG_{name}", int(offset.lstrip("+"), 16))
        expect(f"SHM_REG_{name}_ACCESS", ACCESS[access])
        if reset != "see text":
            expect(f"SHM_REG_{name}_RESET", int(reset, 16))
        parsed = bit_fields(fields)
        if not parsed and fields.startswith("["):
            problem(f"{name}: unparsed fields {fields!r}")
        for high, low, description in parsed:
            field = field_name(description)
            if not field:
                problem(f"{name}: no field name in {description!r}")
                continue
            prefix = f"SHM_{name}_{field}"
            expect(f"{prefix}_SHIFT", low)
            expect(f"{prefix}_MASK", mask(high, low))


def check_build_text(doc_text):
    match = re.search(r"BUILD reads (0x[0-9A-F_]+) in the large build and (0x[0-9A-F_]+) in the small",
                      doc_text)
    if not match:
        problem("BUILD values not found in the text")
        return
    expect("SHM_REG_BUILD_RESET_LARGE", int(match.group(1).replace("_", ""), 16))
    expect("SHM_REG_BUILD_RESET_SMALL", int(match.group(2).replace("_", ""), 16))


def check_layout(prefix, heading, rows):
    seen_names = set()
    for row in rows:
        if len(row) != 3:
            problem(f"{heading}: unparsed layout row {row}")
            continue
        word, bits, text = row
        if text == "Reserved":
            continue
        pair = re.fullmatch(r"(\w+) (\d) in \[(\d+):(\d+)\], (\w+) (\d) in \[(\d+):(\d+)\]", text)
        words = re.fullmatch(r"(\d+) to (\d+)", word)
        if pair and re.fullmatch(r"\d+", word):
            for base in (1, 5):
                name = f"{prefix}_{pair.group(base).upper()}{pair.group(base + 1)}"
                expect(f"{name}_WORD", int(word))
                expect(f"{name}_SHIFT", int(pair.group(base + 3)))
                expect(f"{name}_MASK", mask(int(pair.group(base + 2)), int(pair.group(base + 3))))
            continue
        name = FIELD_NAMES.get((prefix, word, bits)) or field_name(text)
        if not name or name in seen_names:
            problem(f"{heading}: unparsed or repeated field {text!r}")
            continue
        seen_names.add(name)
        if words and bits == "":
            expect(f"{prefix}_{name}_WORD", int(words.group(1)))
            expect(f"{prefix}_{name}_WORDS", int(words.group(2)) - int(words.group(1)) + 1)
            continue
        bit = bit_fields(bits)
        if not re.fullmatch(r"\d+", word) or len(bit) != 1:
            problem(f"{heading}: unparsed layout row {row}")
            continue
        high, low, _ = bit[0]
        expect(f"{prefix}_{name}_WORD", int(word))
        expect(f"{prefix}_{name}_SHIFT", low)
        expect(f"{prefix}_{name}_MASK", mask(high, low))


def check_codes(prefix, heading, rows):
    for row in rows:
        if len(row) != 3 or not re.fullmatch(r"0x[0-9A-F]+", row[0]) or not re.fullmatch(r"\w+", row[1]):
            problem(f"{heading}: unparsed code row {row}")
            continue
        expect(f"{prefix}_{row[1]}", int(row[0], 16))


def main():
    doc_text = DOC.read_text()
    lines = doc_text.splitlines()
    layouts = {
        "4.1 Descriptor": "SHM_DESC",
        "4.2 Candidate entry": "SHM_CAND",
        "4.3 Hit record": "SHM_HIT",
        "4.4 Completion record": "SHM_CPL_REC",
        "4.5 PBCH result record": "SHM_PBCH_REC",
    }
    register_tables = 0
    for heading, text, rows in parse_tables(lines):
        if heading.startswith("3.1"):
            register_tables += 1
            check_registers(heading, text, rows)
        elif heading in layouts:
            first = rows[0] if rows else []
            if len(first) == 3 and re.fullmatch(r"0x[0-9A-F]+", first[0]):
                kind = "SHM_DESC_TYPE" if heading.startswith("4.1") else "SHM_STATUS"
                check_codes(kind, heading, rows)
            else:
                check_layout(layouts[heading], heading, rows)
    if register_tables != 4:
        problem(f"expected 4 register tables in section 3.1, found {register_tables}")
    check_build_text(doc_text)
    for name in sorted(DEFINES):
        checked_kind = (name.startswith("SHM_REG_") or name.startswith("SHM_STATUS_")
                        or re.fullmatch(r"SHM_DESC_TYPE_[A-Z]+", name)
                        or re.search(r"_(SHIFT|MASK|WORD|WORDS)$", name))
        if checked_kind and name not in USED:
            problem(f"{name} is not in the manual")

    if problems:
        for line in problems:
            print(f"header_check: {line}")
        print(f"FAIL {len(problems)} differences")
        return 1
    print(f"PASS {len(USED)} definitions match doc/interface.rst")
    return 0


if __name__ == "__main__":
    sys.exit(main())
