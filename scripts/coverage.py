#!/usr/bin/env python3
import argparse
import fnmatch
import glob
import os
import re
import sys

TARGET = 90.0

# Unit of each RTL file, by file name pattern
UNITS = [
    ("droop agent", ["hrt_droop_agent.sv"]),
    ("activity estimator", ["hrt_activity_estimator.sv", "hrt_estimator_*.sv"]),
    ("calibration", ["hrt_calibration*.sv"]),
    ("limit controller", ["hrt_limit_*.sv", "hrt_rail_*.sv"]),
    ("thermal limiter", ["hrt_thermal_*.sv"]),
    ("allocator", ["hrt_allocator*.sv"]),
    ("actuator", ["hrt_actuator*.sv"]),
    ("ramp limiter", ["hrt_ramp_*.sv"]),
    ("configuration", ["hrt_config*.sv"]),
    ("sequencer", ["hrt_sequencer.sv"]),
    ("monitor", ["hrt_monitor*.sv"]),
    ("shared leaves", ["hrt_pi_loop.sv", "hrt_divider.sv", "hrt_ram_sp.sv", "hrt_sync.sv",
                       "hrt_reset_sync.sv"]),
    ("top level", ["hrt_pmc.sv", "hrt_pkg.sv"]),
]

LINE_RE = re.compile(r"^C '(.*)' (\d+)$")


def unit_of(path):
    name = os.path.basename(path)
    for unit, patterns in UNITS:
        if any(fnmatch.fnmatch(name, pattern) for pattern in patterns):
            return unit
    return name


def parse_key(key):
    fields = {}
    for part in key.split("\x01"):
        if not part:
            continue
        if "\x02" not in part:
            raise ValueError("field without a value")
        name, value = part.split("\x02", 1)
        fields[name] = value
    return fields


# Benches built by their own Makefile record absolute paths
def source_path(path):
    if os.path.isabs(path):
        relative = os.path.relpath(path)
        if not relative.startswith(".."):
            return relative
    return path


def read_points(files):
    """Points merged over instances, parameter values and runs, keyed by source position."""
    points = {}
    for path in files:
        with open(path, encoding="latin-1") as handle:
            header = handle.readline()
            if not header.startswith("# SystemC::Coverage"):
                sys.exit(f"coverage: {path} is not a Verilator coverage file")
            for number, text in enumerate(handle, start=2):
                text = text.rstrip("\n")
                if not text:
                    continue
                match = LINE_RE.match(text)
                if not match:
                    sys.exit(f"coverage: unparsed line {number} of {path}")
                try:
                    fields = parse_key(match.group(1))
                except ValueError:
                    sys.exit(f"coverage: unparsed key on line {number} of {path}")
                for name in ("f", "l", "t"):
                    if name not in fields:
                        sys.exit(f"coverage: line {number} of {path} has no '{name}' field")
                # The page names the module variant, which changes with the parameters
                # and between builds, so only its kind is kept
                position = (source_path(fields["f"]), int(fields["l"]), fields.get("n", ""),
                            fields["t"], fields.get("o", ""), fields.get("page", "").split("/")[0])
                points[position] = points.get(position, 0) + int(match.group(2))
    return points


def read_exclusions(path):
    rules = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, start=1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 2)
            if len(parts) < 3:
                sys.exit(f"coverage: exclusion on line {number} needs a file, a range and a reason")
            pattern, span, reason = parts
            if pattern == "cover":
                rules.append({"kind": "cover", "name": span, "reason": reason, "line": number,
                              "used": 0})
                continue
            if span == "assertions":
                rules.append({"file": pattern, "kind": "assertions", "reason": reason,
                              "line": number, "used": 0})
                continue
            match = re.fullmatch(r"(\d+)(?:-(\d+))?(?::([a-z_]+))?", span)
            if not match:
                sys.exit(f"coverage: exclusion on line {number} has no line range")
            first = int(match.group(1))
            last = int(match.group(2) or first)
            rules.append({"file": pattern, "kind": "lines", "first": first, "last": last,
                          "arm": match.group(3), "reason": reason, "line": number, "used": 0,
                          "hit": 0})
    return rules


def assertion_lines(path):
    """Lines inside `ifndef SYNTHESIS blocks, which hold checks and no logic."""
    lines = set()
    depth = 0
    inside = False
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, start=1):
            stripped = text.strip()
            if stripped.startswith("`ifndef SYNTHESIS"):
                inside = True
                depth = 1
                lines.add(number)
                continue
            if inside:
                lines.add(number)
                if stripped.startswith("`ifdef") or stripped.startswith("`ifndef"):
                    depth += 1
                elif stripped.startswith("`endif"):
                    depth -= 1
                    if depth == 0:
                        inside = False
    return lines


def excluded(rules, path, line, comment, cache):
    for rule in rules:
        if rule["kind"] == "cover" or not fnmatch.fnmatch(path, rule["file"]):
            continue
        if (rule["kind"] == "lines" and rule["first"] <= line <= rule["last"]
                and rule["arm"] in (None, comment)):
            rule["used"] += 1
            return rule
        if rule["kind"] == "assertions":
            if path not in cache:
                cache[path] = assertion_lines(path)
            if line in cache[path]:
                rule["used"] += 1
                return rule
    return None


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", help="folder holding the .dat files of the test runs")
    parser.add_argument("exclusions", help="committed exclusion file")
    parser.add_argument("--report", help="file to write the report to")
    args = parser.parse_args()

    files = sorted(glob.glob(os.path.join(args.folder, "**", "*.dat"), recursive=True))
    if not files:
        sys.exit(f"coverage: no coverage files under {args.folder}; run make test first")
    tops = [path for path in files if os.path.basename(path).startswith("top-")]
    if not tops:
        sys.exit("coverage: no top-level coverage file, so the cover points cannot be read")

    points = read_points(files)
    rules = read_exclusions(args.exclusions)
    cache = {}
    out = []

    # LINES AND BRANCHES
    units = {}
    skipped = 0
    for (path, line, _col, kind, comment, _page), count in points.items():
        if not path.startswith("rtl/") or kind not in ("line", "branch"):
            continue
        rule = excluded(rules, path, line, comment, cache)
        if rule:
            skipped += 1
            if count > 0 and rule["kind"] == "lines":
                rule["hit"] += 1
            continue
        figures = units.setdefault(unit_of(path), {"line": [0, 0], "branch": [0, 0]})
        figures[kind][1] += 1
        if count > 0:
            figures[kind][0] += 1

    if not units:
        sys.exit("coverage: no RTL coverage points found")

    out.append(f"{'Unit':<20} {'Lines':>14} {'%':>7} {'Branches':>14} {'%':>7}")
    totals = {"line": [0, 0], "branch": [0, 0]}
    for unit in sorted(units):
        figures = units[unit]
        for kind in totals:
            totals[kind][0] += figures[kind][0]
            totals[kind][1] += figures[kind][1]
        out.append(f"{unit:<20} {figures['line'][0]:>6}/{figures['line'][1]:<7}"
                   f"{percent(*figures['line']):>7.1f} {figures['branch'][0]:>6}/"
                   f"{figures['branch'][1]:<7}{percent(*figures['branch']):>7.1f}")
    line_pct = percent(*totals["line"])
    branch_pct = percent(*totals["branch"])
    out.append(f"{'whole RTL':<20} {totals['line'][0]:>6}/{totals['line'][1]:<7}{line_pct:>7.1f} "
               f"{totals['branch'][0]:>6}/{totals['branch'][1]:<7}{branch_pct:>7.1f}")
    out.append(f"{skipped} points excluded by {args.exclusions}")

    # MISSED POINTS
    missed = sorted((path, line, kind, comment)
                    for (path, line, _c, kind, comment, _p), count in points.items()
                    if path.startswith("rtl/") and kind in ("line", "branch") and count == 0
                    and excluded(rules, path, line, comment, cache) is None)
    failures = []
    for rule in rules:
        if rule["kind"] != "cover" and rule["used"] == 0:
            failures.append(f"exclusion on line {rule['line']} matches no coverage point")
        # A line range claims its points cannot be reached, which a hit disproves
        if rule.get("hit"):
            failures.append(f"exclusion on line {rule['line']} matches points that were hit "
                            f"({rule['hit']})")

    # COVER POINTS
    covers = {}
    for (path, line, _col, kind, comment, page), count in points.items():
        if page.startswith("v_user") and path.startswith("dv/tb/"):
            name = comment or f"{path}:{line}"
            covers[name] = covers.get(name, 0) + count
    out.append("")
    # A waived cover point must exist and stay unhit, so a waiver is removed
    # once the test that reaches it passes again
    waived = {rule["name"]: rule for rule in rules if rule["kind"] == "cover"}
    out.append(f"{'Cover point':<40} {'Hits':>10}")
    for name in sorted(covers):
        note = "  waived" if name in waived else ""
        out.append(f"{name:<40} {covers[name]:>10}{note}")
        if name in waived:
            waived[name]["used"] += 1
            if covers[name] != 0:
                failures.append(f"waived cover point {name} was hit, so its waiver on line "
                                f"{waived[name]['line']} must go")
        elif covers[name] == 0:
            failures.append(f"cover point {name} never hit")
    for name, rule in waived.items():
        if rule["used"] == 0:
            failures.append(f"waiver on line {rule['line']} names no cover point ({name})")
    if not covers:
        failures.append("no cover points found in the top-level coverage files")

    if line_pct < TARGET:
        failures.append(f"line coverage {line_pct:.1f}% below {TARGET:.0f}%")
    if branch_pct < TARGET:
        failures.append(f"branch coverage {branch_pct:.1f}% below {TARGET:.0f}%")
    for unit in sorted(units):
        for kind in ("line", "branch"):
            unit_pct = percent(*units[unit][kind])
            if unit_pct < TARGET:
                failures.append(f"{unit} {kind} coverage {unit_pct:.1f}% below {TARGET:.0f}%")

    out.append("")
    out.append(f"{len(missed)} RTL points never hit")
    report = "\n".join(out)
    missed_text = "\n".join(f"  {path}:{line} {kind} {comment}"
                            for path, line, kind, comment in missed)
    if args.report:
        with open(args.report, "w", encoding="utf-8") as handle:
            handle.write(report + "\n" + missed_text + "\n")
    print(report)
    for failure in failures:
        print(f"coverage: FAIL {failure}")
    print(f"coverage: lines {line_pct:.1f}%, branches {branch_pct:.1f}%, "
          f"{sum(1 for c in covers.values() if c)} of {len(covers)} cover points hit")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
