#!/usr/bin/env python3
"""Coverage gate over the merged data of the top-level tests."""
import argparse
import collections
import pathlib
import re
import subprocess
import sys

TARGET = 90.0
TYPES = ("line", "branch")
PLAN_PAGE = "v_user/plan"

# An exclusion whose text has moved by up to this many lines still applies, at
# the line that now holds the text
DRIFT = 5


def read_points(path):
    points = []
    for text in path.read_text(encoding="latin-1").splitlines():
        if not text.startswith("C '"):
            continue
        key, count = text[3:].rsplit("' ", 1)
        fields = dict(item.split("\x02", 1) for item in key.split("\x01")[1:])
        points.append((text, fields, int(count)))
    return points


def point_lines(fields):
    lines = set()
    for part in fields.get("S", fields["l"]).split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def find_anchor(source_lines, line, anchor):
    """Nearest line to the listed one that holds the anchor text, or None."""
    for distance in range(DRIFT + 1):
        for candidate in sorted({line - distance, line + distance}):
            if 1 <= candidate <= len(source_lines) and anchor in source_lines[candidate - 1]:
                return candidate
    return None


def read_exclusions(path, root, errors):
    exclusions = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        parts = [part.strip() for part in text.split("|")]
        if len(parts) != 4 or not all(parts):
            errors.append(f"{path.name}:{number}: needs location | type | text | reason")
            continue
        location, kind, anchor, reason = parts
        name, _, span = location.partition(":")
        first, _, last = span.partition("-")
        if kind not in ("line", "branch", "both") or not first.isdigit():
            errors.append(f"{path.name}:{number}: bad location or type")
            continue
        source = root / name
        lines = range(int(first), int(last or first) + 1)
        if not source.is_file():
            errors.append(f"{path.name}:{number}: {name} does not exist")
            continue
        source_lines = source.read_text().splitlines()
        found = find_anchor(source_lines, lines[0], anchor)
        if found is None:
            errors.append(f"{path.name}:{number}: no line within {DRIFT} of line {first} of {name} "
                          f"holds '{anchor}'")
            continue
        if found != lines[0]:
            print(f"coverage-check: note: {path.name}:{number}: '{anchor}' is now at line {found} "
                  f"of {name}")
            lines = range(found, found + len(lines))
            location = f"{name}:{found}" + (f"-{found + len(lines) - 1}" if last else "")
        types = TYPES if kind == "both" else (kind,)
        exclusions.append({"file": source.resolve(), "lines": set(lines), "types": types,
                           "location": location, "kind": kind, "reason": reason, "used": 0, "hit": 0})
    return exclusions


def summary(data, kind, annotate):
    result = subprocess.run(["verilator_coverage", "--filter-type", kind, "--annotate-min", "1",
                             "--annotate", str(annotate), str(data)],
                            capture_output=True, text=True, check=False)
    match = re.search(r"covered\s*:\s*[\d.]+%\s*\((\d+)/(\d+)\)", result.stdout)
    if result.returncode != 0 or not match:
        return None
    return int(match.group(1)), int(match.group(2))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", type=pathlib.Path, required=True)
    parser.add_argument("--exclusions", type=pathlib.Path, required=True)
    parser.add_argument("--rtl", type=pathlib.Path, required=True)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    parser.add_argument("--files", action="append", metavar="GLOB",
                        help="count only these sources, globs relative to the folder above --rtl")
    parser.add_argument("--plan", type=pathlib.Path,
                        help="test plan cover points that the harness writes as user points")
    args = parser.parse_args()
    root = args.rtl.resolve().parent
    errors = []

    rtl = args.rtl.resolve()
    sources = None
    if args.files:
        sources = {path.resolve() for pattern in args.files for path in root.glob(pattern)}
        if not sources:
            print(f"coverage-check: FAIL, no source matches {' '.join(args.files)}")
            return 1

    def counted(name):
        path = pathlib.Path(name).resolve()
        return path in sources if sources is not None else rtl in path.parents

    if not args.data.is_file():
        print(f"coverage-check: FAIL, no coverage data at {args.data} (run make coverage first)")
        return 1
    points = read_points(args.data)
    exclusions = read_exclusions(args.exclusions, root, errors)

    # Excluded points are dropped from a copy of the data. Line and branch
    # points outside rtl/, or outside the --files sources, belong to the
    # testbench, the bound properties or another block, so they are dropped too.
    kept = []
    for text, fields, count in points:
        excluded = False
        if fields.get("t") in TYPES and not counted(fields["f"]):
            continue
        if fields.get("t") in TYPES:
            lines = point_lines(fields)
            for item in exclusions:
                if (fields["t"] in item["types"] and pathlib.Path(fields["f"]).resolve() == item["file"]
                        and lines & item["lines"]):
                    item["used"] += 1
                    item["hit"] += int(count > 0)
                    excluded = True
        if not excluded:
            kept.append(text)
    args.out.mkdir(parents=True, exist_ok=True)
    filtered = args.out / "coverage_kept.dat"
    filtered.write_text("# SystemC::Coverage-3\n" + "\n".join(kept) + "\n", encoding="latin-1")

    print("exclusions:")
    if not exclusions:
        print("  none")
    for item in exclusions:
        print(f"  {item['location']} ({item['kind']}, {item['used']} points): {item['reason']}")
        if not item["used"]:
            errors.append(f"exclusion {item['location']} matches no coverage point")
        elif item["hit"]:
            errors.append(f"exclusion {item['location']} matches {item['hit']} points that the "
                          "tests reach, so it names the wrong line or the point is reachable")

    # Line and branch figures with the exclusions applied
    for kind in TYPES:
        figures = summary(filtered, kind, args.out / f"annotate-{kind}")
        if figures is None or figures[1] == 0:
            errors.append(f"no {kind} figure from verilator_coverage")
            continue
        percent = 100.0 * figures[0] / figures[1]
        print(f"{kind}: {percent:.2f}% ({figures[0]}/{figures[1]}), target {TARGET:.0f}%")
        if percent < TARGET:
            errors.append(f"{kind} coverage {percent:.2f}% is below {TARGET:.0f}%")

    # Cover points of the RTL against the user points in the data
    declared = []
    for source in sorted(sources) if sources is not None else sorted(args.rtl.rglob("*.sv")):
        for match in re.finditer(r"`SWL_COVER\(\s*(\w+)", source.read_text()):
            declared.append((source.name, match.group(1)))
    hits = collections.defaultdict(int)
    seen = set()
    plan_hits = collections.defaultdict(int)
    for _, fields, count in points:
        if fields.get("page") == PLAN_PAGE:
            plan_hits[fields.get("o", "")] += count
        elif fields.get("t") == "user":
            key = (pathlib.Path(fields["f"]).name, fields.get("o", ""))
            seen.add(key)
            hits[key] += count
    if declared and not seen:
        errors.append("the coverage data holds no cover points; the harness must be built with "
                      "Verilator's --coverage-user for SWL_COVER properties to be counted")
    else:
        missed = 0
        for key in declared:
            if key not in seen:
                errors.append(f"cover point {key[1]} of {key[0]} is not in the coverage data")
            elif hits[key] == 0:
                missed += 1
                errors.append(f"cover point {key[1]} of {key[0]} was never hit")
        print(f"cover points: {len(declared) - missed} of {len(declared)} hit")

    # Test plan cover points, one "name | description" a line
    if args.plan:
        planned = []
        for text in args.plan.read_text().splitlines():
            if text.strip() and not text.startswith("#"):
                planned.append(text.split("|", 1)[0].strip())
        reached = 0
        for name in planned:
            if name not in plan_hits:
                errors.append(f"test plan cover point {name} is not in the coverage data")
            elif plan_hits[name] == 0:
                errors.append(f"test plan cover point {name} was never hit")
            else:
                reached += 1
        print(f"test plan cover points: {reached} of {len(planned)} hit")

    for error in errors:
        print(f"coverage-check: {error}")
    print("coverage-check: " + ("FAIL" if errors else "PASS"))
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
