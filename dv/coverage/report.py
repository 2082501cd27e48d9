#!/usr/bin/env python3
# =============================================================================
# report.py : line, branch and cover point summary of merged coverage
# =============================================================================

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

UNITS = ["csw_ingress", "csw_egress", "csw_store", "csw_queue", "csw_fc", "csw_cfg", "csw_err",
         "csw_svc", "csw_top"]
KINDS = {"all", "function", "returns", "block", "case", "if", "elsif", "else", "cond_then", "cond_else"}
POINT = re.compile(r"^C '(?P<keys>[^']*)' (?P<count>\d+)$")


# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------
def rtl_files(rtl: Path) -> list[str]:
    names = []
    for line in (rtl / "csw.f").read_text().splitlines():
        line = re.sub(r"(//|#).*", "", line).strip()
        if line and not line.startswith(("-", "+")):
            names.append(Path(line).name)
    return names


def read_points(path: Path, errors: list[str]) -> list[dict]:
    points = []
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not line or line.startswith("#"):
            continue
        match = POINT.match(line)
        fields = match and dict(item.split("\x02", 1) for item in match["keys"].split("\x01")[1:]
                                if "\x02" in item)
        if not fields or not {"f", "l", "page"} <= fields.keys():
            errors.append(f"{path}:{number}: cannot parse coverage line")
            continue
        fields["count"] = int(match["count"])
        points.append(fields)
    return points


def lines_of(point: dict) -> list[int]:
    lines = []
    for part in (point.get("S") or point["l"]).split(","):
        first, _, last = part.partition("-")
        lines += range(int(first), int(last or first) + 1)
    return lines


def read_exclusions(path: Path, rtl: Path, errors: list[str]) -> list[tuple]:
    rules = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        if not raw.strip() or raw.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in raw.split("|")]
        where = f"{path}:{number}"
        kind, _, occurrence = fields[1].partition(":") if len(fields) == 4 else ("", "", "")
        if len(fields) != 4 or not all(fields) or kind not in KINDS or not re.fullmatch(r"\d*", occurrence):
            errors.append(f"{where}: expected 'file | kind[:occurrence] | source text | reason'")
            continue
        name, _, text, _ = fields
        source = rtl / name
        if not source.is_file():
            errors.append(f"{where}: no file {name}")
            continue
        lines = source.read_text().splitlines()
        found = [index for index, line in enumerate(lines, 1) if text in line]
        if occurrence:
            found = found[int(occurrence) - 1:int(occurrence)]
        if not found:
            errors.append(f"{where}: '{text}' not found in {name}")
            continue
        for first in found:
            span = {first}
            if kind in ("function", "returns"):
                ends = [index for index in range(first, len(lines) + 1) if "endfunction" in lines[index - 1]]
                if "function" not in lines[first - 1] or not ends:
                    errors.append(f"{where}: '{text}' does not open a function")
                    break
                span = set(range(first, ends[0] + 1))
                if kind == "returns":
                    span = {index for index in span if "return" in lines[index - 1]}
            rules.append((name, kind, span, where))
    return rules


# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------
def excludes(rule: tuple, line: int, span: list[int], comment: str) -> bool:
    """A point is taken by a rule on its first line, or for returns on any line of its block."""
    _, kind, lines, _ = rule
    if kind == "returns":
        return comment in ("case", "if", "elsif") and bool(lines.intersection(span))
    return line in lines and kind in ("all", "function", comment)


def unit_of(name: str) -> str:
    stem = Path(name).stem
    owners = [unit for unit in UNITS if stem == unit or stem.startswith(unit + "_")]
    return max(owners, key=len) if owners else stem


def percent(hit: int, total: int) -> float:
    return 100.0 * hit / total if total else 100.0


def main() -> int:
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", type=Path, required=True)
    parser.add_argument("--min", type=float, required=True)
    parser.add_argument("--exclusions", type=Path, required=True)
    parser.add_argument("--merged", type=Path, required=True)
    parser.add_argument("data", type=Path, nargs="+")
    args = parser.parse_args()

    errors: list[str] = []

    # Every module that left results must have left coverage data
    for data in args.data:
        if not data.is_file():
            errors.append(f"missing coverage data {data}")
    for sim in Path("build").glob("sim-*/coverage"):
        for results in sim.parent.glob("*.results.xml"):
            module = results.name.removesuffix(".results.xml")
            if not (sim / f"{module}.dat").is_file():
                errors.append(f"{module} ran in {sim.parent} but left no coverage data")
    for results in Path("build").glob("unit-coverage/*/results.xml"):
        if not (results.parent / "coverage.dat").is_file():
            errors.append(f"{results.parent.name} ran but left no coverage data")

    rtl = rtl_files(args.rtl)
    rules = read_exclusions(args.exclusions, args.rtl, errors)
    points = read_points(args.merged, errors)

    # Instances of one module are summed
    merged: dict[tuple, int] = defaultdict(int)
    for point in points:
        name = Path(point["f"]).name
        key = (name, point["page"].split("/")[0], int(point["l"]), point.get("n", ""), point.get("o", ""),
               point.get("S", ""), point.get("bin", ""))
        merged[key] += point["count"]

    used = set()
    line_hits: dict[tuple, int] = {}
    branch = defaultdict(lambda: [0, 0])
    # Cover points are named by file and label, which a reformatted file keeps
    covers: dict[tuple, tuple] = {}
    missed = []
    dropped = defaultdict(int)
    for (name, page, line, column, comment, span, bin_name), count in sorted(merged.items()):
        if page in ("v_user", "v_covergroup"):
            label = (name, comment or bin_name)
            covers[label] = (min(line, covers.get(label, (line, 0))[0]), covers.get(label, (line, 0))[1] + count)
            continue
        if name not in rtl or page not in ("v_line", "v_branch"):
            continue
        point = {"l": str(line), "S": span}
        excluded = [rule for rule in rules if rule[0] == name and excludes(rule, line, lines_of(point), comment)]
        if excluded:
            dropped[page] += 1
            used.update(rule[3] for rule in excluded)
            if count:
                errors.append(f"{excluded[0][3]}: excludes {name}:{line} {comment}, which was reached")
            continue
        if count == 0:
            missed.append(f"{name}:{line} {comment} {span}".rstrip())
        for number in lines_of(point):
            line_hits[(name, number)] = max(line_hits.get((name, number), 0), count)
        if page == "v_branch":
            branch[name][0] += count > 0
            branch[name][1] += 1

    for where in sorted({rule[3] for rule in rules} - used):
        errors.append(f"{where}: matches no coverage point")

    # Per unit
    table = defaultdict(lambda: [0, 0, 0, 0])
    for (name, _), count in line_hits.items():
        table[unit_of(name)][0] += count > 0
        table[unit_of(name)][1] += 1
    for name, (hit, total) in branch.items():
        table[unit_of(name)][2] += hit
        table[unit_of(name)][3] += total

    print(f"{'unit':<14} {'lines':>16} {'branches':>16}")
    for unit in sorted(table):
        lhit, ltotal, bhit, btotal = table[unit]
        print(f"{unit:<14} {lhit:>5}/{ltotal:<5} {percent(lhit, ltotal):5.1f}% "
              f"{bhit:>5}/{btotal:<5} {percent(bhit, btotal):5.1f}%")
    lhit, ltotal, bhit, btotal = (sum(row[k] for row in table.values()) for k in range(4))
    print(f"{'total':<14} {lhit:>5}/{ltotal:<5} {percent(lhit, ltotal):5.1f}% "
          f"{bhit:>5}/{btotal:<5} {percent(bhit, btotal):5.1f}%")

    print(f"excluded with reasons: {dropped['v_line']} line and {dropped['v_branch']} branch points")

    # Cover points
    covers = [(name, line, label, count) for (name, label), (line, count) in sorted(covers.items(),
                                                                                      key=lambda item: item[1])]
    missed_covers = [cover for cover in covers if cover[3] == 0]
    print(f"\ncover points: {len(covers) - len(missed_covers)} of {len(covers)} hit")
    for name, line, label, count in covers:
        print(f"  {label:<28} {count:>10}  {name}:{line}")

    # Points not reached and not excluded, for the reader
    listing = args.merged.parent / "missed.txt"
    listing.write_text("".join(f"{entry}\n" for entry in missed))
    print(f"\n{len(missed)} line and branch points not reached, listed in {listing}")

    if ltotal == 0 or btotal == 0:
        errors.append("no RTL line or branch point found")
    if percent(lhit, ltotal) < args.min:
        errors.append(f"line coverage {percent(lhit, ltotal):.1f}% below {args.min:g}%")
    if percent(bhit, btotal) < args.min:
        errors.append(f"branch coverage {percent(bhit, btotal):.1f}% below {args.min:g}%")
    if not covers:
        errors.append("no cover point found")
    for name, line, label, _ in missed_covers:
        errors.append(f"cover point {label} ({name}:{line}) never hit")

    for error in errors:
        print(f"coverage: {error}")
    print("coverage: " + ("failed" if errors else "passed"))
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
