#!/usr/bin/env python3
# =============================================================================
# draw.py : draw mutant lines and append them to the table
# =============================================================================

import hashlib
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "mutants" / "mutants.tsv"
RANDOM_SOURCE = ROOT / "build" / "mutants" / "random-source"

SEED_TEXT = "clarkia-psw mutants"
PER_CLASS = {"control": 15, "data": 15}
SKIPPED_FILES = {"csw_top.sv", "csw_ram_sp.sv"}
UNITS = [
    "csw_ingress", "csw_store", "csw_queue", "csw_fc",
    "csw_egress", "csw_cfg", "csw_err", "csw_svc",
]

HEADER = """\
# =============================================================================
# mutants.tsv : deliberate test bugs for mutation runs
# =============================================================================
# Every row below is a planted one-line fault. It is applied only to a copy of
# rtl/ under build/mutants and never to the product sources.
id\tunit\tfile\tline\told\tnew\tclass\ttest
"""

# =============================================================================
# Fault operators, tried in this order
# =============================================================================

OPERATORS = [
    (r" == ", " != "),
    (r" != ", " == "),
    (r" && ", " || "),
    (r" \|\| ", " && "),
    (r" < ", " <= "),
    (r" >= ", " > "),
    (r" > ", " >= "),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r"\+ 1\b(?!')", "+ 2"),
    (r"- 1\b(?!')", "- 2"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"~(?=[\w(])", ""),
    (r"!(?=[\w(])", ""),
]

CONTROL = re.compile(
    r"valid|ready|state|credit|cred|count|cnt|ptr|req|gnt|grant|ack|full|"
    r"empty|head|tail|free|alloc|stall|busy|pend|stamp|elig|avail|limit|"
    r"upd|last|sop|eop|flush|push|pop|sel|enable|_en\b|fill|dirty|done|"
    r"first|quiet|since|inf\b|inf_|\bif \(|\bcase \(|\?|&&|\|\|"
)

SKIPPED_LINES = re.compile(
    r"^\s*(//|input\b|output\b|inout\b|parameter\b|localparam\b|typedef\b|"
    r"import\b|module\b|endmodule\b|for \(|`|(logic|wire|bit|int|genvar|\w+_[te])\b)|"
    r"\b(assert|assume|cover|property|\$error|\$fatal|\$display|i_rst_n)\b"
)

# =============================================================================
# Candidate lines
# =============================================================================


def candidates():
    lines = []
    listed = re.findall(r"^\s*(csw_\w+\.sv)\s*$", (ROOT / "rtl" / "csw.f").read_text(), re.M)
    for path in sorted(ROOT / "rtl" / name for name in listed):
        if path.name in SKIPPED_FILES or path.name.endswith("_pkg.sv"):
            continue
        in_checks = False
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            # Assertions sit under `ifndef SYNTHESIS and are not mutated
            if re.match(r"\s*`ifndef SYNTHESIS", text):
                in_checks = True
            if in_checks:
                if re.match(r"\s*`endif", text):
                    in_checks = False
                continue
            if "\t" in text or SKIPPED_LINES.search(text):
                continue
            if operators_for(code_of(text.strip())):
                lines.append(f"rtl/{path.name}\t{number}")
    return lines


def code_of(text):
    return text.split("//", 1)[0]


def operators_for(code):
    return [op for op in OPERATORS if re.search(op[0], code)]


def shuffled(lines):
    RANDOM_SOURCE.parent.mkdir(parents=True, exist_ok=True)
    stream = b"".join(
        hashlib.sha256(f"{SEED_TEXT}:{block}".encode()).digest() for block in range(8192)
    )
    RANDOM_SOURCE.write_bytes(stream)
    result = subprocess.run(
        ["shuf", f"--random-source={RANDOM_SOURCE}"],
        input="\n".join(lines) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.splitlines()


# =============================================================================
# Table
# =============================================================================


def read_table():
    if not TABLE.exists():
        TABLE.write_text(HEADER)
    rows = []
    for text in TABLE.read_text().splitlines():
        if text.startswith("#") or text.startswith("id\t") or not text.strip():
            continue
        rows.append(text.split("\t"))
    return rows


def unit_of(file):
    stem = pathlib.Path(file).stem
    for unit in UNITS:
        if stem == unit or stem.startswith(unit + "_"):
            return unit
    return stem


def catching_test(unit):
    short = unit.removeprefix("csw_")
    for folder in (f"dv/unit/{short}", f"dv/unit/{unit}"):
        if (ROOT / folder).is_dir():
            return folder
    return "dv/test_top.py"


def main():
    rows = read_table()
    taken = {(row[2], row[4]) for row in rows}
    wanted = dict(PER_CLASS)
    for row in rows:
        wanted[row[6]] -= 1
    next_id = 1 + max((int(row[0][1:]) for row in rows), default=0)

    # Each row goes to the unit with the fewest rows that still offers a line
    # of a wanted class, taking that unit's next line in the shuffled order,
    # so a unit drawn after the others catches up first
    share = {}
    for row in rows:
        share[row[1]] = share.get(row[1], 0) + 1
    pool = []
    for entry in shuffled(candidates()):
        file, line = entry.split("\t")
        old = (ROOT / file).read_text().splitlines()[int(line) - 1].strip()
        kind = "control" if CONTROL.search(code_of(old)) else "data"
        pool.append((file, line, old, kind, unit_of(file)))

    added = []
    while True:
        open_lines = [
            entry for entry in pool if wanted[entry[3]] > 0 and (entry[0], entry[2]) not in taken
        ]
        if not open_lines:
            break
        fewest = min(share.get(entry[4], 0) for entry in open_lines)
        file, line, old, kind, unit = next(
            entry for entry in open_lines if share.get(entry[4], 0) == fewest
        )

        # Rotate through the operators that fit, so one operator does not dominate
        fits = operators_for(code_of(old))
        pattern, replacement = fits[next_id % len(fits)]
        code = code_of(old)
        new = re.sub(pattern, replacement, code, count=1) + old[len(code):]

        added.append([f"M{next_id:02d}", unit, file, line, old, new, kind, catching_test(unit)])
        taken.add((file, old))
        share[unit] = share.get(unit, 0) + 1
        wanted[kind] -= 1
        next_id += 1

    with TABLE.open("a") as table:
        for row in added:
            table.write("\t".join(row) + "\n")

    print(f"draw: {len(added)} rows added, {len(rows) + len(added)} in {TABLE.relative_to(ROOT)}")
    short = {kind: count for kind, count in wanted.items() if count > 0}
    if short:
        print(f"draw: too few candidate lines, still missing {short}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
