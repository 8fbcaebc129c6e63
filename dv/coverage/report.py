#!/usr/bin/env python3
"""Per-unit line and branch coverage of a merged Verilator coverage file."""
import argparse
import collections
import fnmatch
import glob
import re
import sys

TARGET = 90.0


def parse_points(path):
    """Counts per point, summed over instances and builds."""
    points = collections.Counter()
    with open(path, encoding="utf-8", errors="replace") as data:
        header = data.readline()
        if not header.startswith("# SystemC::Coverage"):
            sys.exit(f"ERROR {path}: not a Verilator coverage file")
        for number, line in enumerate(data, 2):
            match = re.match(r"^C '(.*)' (\d+)$", line.rstrip("\n"))
            if not match:
                sys.exit(f"ERROR {path}:{number}: unparsed line")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            source = fields.get("f", "")
            at = source.rfind("rtl/")
            source = source[at:] if at >= 0 else source
            # Specializations of one module name their page by parameters, so the page is cut
            # back to the module name.
            module = fields.get("page", "").split("/")[-1].split("__")[0]
            key = (source, int(fields.get("l", 0)), fields.get("n", ""), fields.get("t", ""),
                   fields.get("o", ""), module)
            points[key] += int(match.group(2))
    return points


def check_files(list_path):
    """Every coverage file of the run must be a whole Verilator coverage file."""
    with open(list_path, encoding="utf-8") as listing:
        paths = [line.strip() for line in listing if line.strip()]
    if not paths:
        sys.exit(f"ERROR {list_path}: no coverage file")
    for path in paths:
        with open(path, encoding="utf-8", errors="replace") as data:
            if not data.readline().startswith("# SystemC::Coverage"):
                sys.exit(f"ERROR {path}: not a Verilator coverage file")
            # A second model of one process writes a file with no point, because the first
            # model already wrote and cleared the counters they share.
            for number, line in enumerate(data, 2):
                if not re.match(r"^C '.*' \d+$", line.rstrip("\n")):
                    sys.exit(f"ERROR {path}:{number}: unparsed line")
    return len(paths)


def read_table(path, columns):
    rows = []
    with open(path, encoding="utf-8") as table:
        for number, line in enumerate(table, 1):
            if not line.strip() or line.startswith("#"):
                continue
            cells = line.rstrip("\n").split("\t")
            if len(cells) != columns or not cells[-1].strip():
                sys.exit(f"ERROR {path}:{number}: expected {columns} tab-separated columns")
            rows.append(cells)
    return rows


def function_lines(rules):
    """A rule can name a function instead of lines, so that edits above it do not move the rule."""
    resolved = []
    for pattern, lines, kinds, reason in rules:
        if lines.startswith("function "):
            name = lines.split()[1]
            first = last = None
            with open(pattern, encoding="utf-8") as source:
                for number, text in enumerate(source, 1):
                    if first is None and re.search(rf"\bfunction\b.*\b{name}\s*\(", text):
                        first = number
                    elif first is not None and re.search(r"\bendfunction\b", text):
                        last = number
                        break
            if first is None or last is None:
                sys.exit(f"ERROR exclusion {pattern} {lines}: no such function")
            lines = f"{first}-{last}"
        resolved.append((pattern, lines, kinds, reason))
    return resolved


def excluded(rules, source, line, kind, comment=""):
    for pattern, lines, kinds, _ in rules:
        if not fnmatch.fnmatch(source, pattern):
            continue
        # A kind can be narrowed to one arm, branch:if being the arm taken when the condition holds.
        if kinds != "all" and kind not in kinds.split(",") and f"{kind}:{comment}" not in kinds.split(","):
            continue
        if lines == "*":
            return True
        first, _, last = lines.partition("-")
        if int(first) <= line <= int(last or first):
            return True
    return False


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--files", help="list of the coverage files that were merged into data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-points", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--uncovered", type=int, default=12)
    args = parser.parse_args()

    if args.files:
        check_files(args.files)
    points = parse_points(args.data)
    rules = function_lines(read_table(args.exclusions, 4))
    cover_points = read_table(args.cover_points, 4)

    # RTL POINTS PER UNIT
    # Line points are Verilator's statement blocks, branch points the arms of if, case and ?:.
    totals = collections.defaultdict(lambda: collections.Counter())
    missed = collections.defaultdict(list)
    used_rules = collections.Counter()
    for (source, line, column, kind, comment, _), count in points.items():
        if not source.startswith("rtl/") or source.startswith("rtl/sva/"):
            continue
        if kind not in ("line", "branch"):
            continue
        unit = source.split("/")[1]
        if excluded(rules, source, line, kind, comment):
            totals[unit][kind + "_excluded"] += 1
            continue
        totals[unit][kind] += 1
        if count:
            totals[unit][kind + "_hit"] += 1
        else:
            missed[unit].append(f"{source}:{line} {kind} {comment}")

    # Sources with no point at all were built by no suite, or hold no statements.
    seen = {key[0] for key in points}
    unbuilt = []
    for path in sorted(glob.glob("rtl/*/*.sv")):
        if path.startswith("rtl/sva/") or path in seen:
            continue
        if excluded(rules, path, 0, "all"):
            continue
        unbuilt.append(path)

    lines = []
    failed = []
    lines.append(f"{'unit':<8} {'lines':>15} {'line %':>7} {'branches':>15} {'branch %':>8} "
                 f"{'excluded':>8}  result")
    grand = collections.Counter()
    for unit in sorted(totals):
        counts = totals[unit]
        grand.update(counts)
        line_pct = 100.0 * counts["line_hit"] / counts["line"] if counts["line"] else 100.0
        branch_pct = 100.0 * counts["branch_hit"] / counts["branch"] if counts["branch"] else 100.0
        result = "ok" if line_pct >= TARGET and branch_pct >= TARGET else "BELOW 90 %"
        if result != "ok":
            failed.append(unit)
        lines.append(
            f"{unit:<8} {counts['line_hit']:>7}/{counts['line']:<7} {line_pct:>7.1f} "
            f"{counts['branch_hit']:>7}/{counts['branch']:<7} {branch_pct:>8.1f} "
            f"{counts['line_excluded'] + counts['branch_excluded']:>8}  {result}")
    line_pct = 100.0 * grand["line_hit"] / max(grand["line"], 1)
    branch_pct = 100.0 * grand["branch_hit"] / max(grand["branch"], 1)
    lines.append(f"{'all':<8} {grand['line_hit']:>7}/{grand['line']:<7} {line_pct:>7.1f} "
                 f"{grand['branch_hit']:>7}/{grand['branch']:<7} {branch_pct:>8.1f} "
                 f"{grand['line_excluded'] + grand['branch_excluded']:>8}")

    # COVER POINTS
    # A cover point is met when its cover property fired at least once in any run.
    lines.append("")
    lines.append(f"{'cover point':<40} {'count':>10}  case")
    user = collections.Counter()
    for (source, _, _, kind, comment, page), count in points.items():
        if kind == "user":
            user[(page, comment)] += count
    unmet = []
    for name, module, label, case in cover_points:
        matches = [count for (page_module, comment), count in user.items()
                   if page_module == module and comment.split(".")[-1] == label]
        if not matches:
            lines.append(f"{name:<40} {'absent':>10}  {case}")
            unmet.append(name)
            continue
        total = sum(matches)
        lines.append(f"{name:<40} {total:>10}  {case}")
        if total == 0:
            unmet.append(name)

    # Cover properties outside the test plan are listed for information and never fail.
    listed = {(module, label) for _, module, label, _ in cover_points}
    others = collections.Counter()
    for (page_module, comment), count in user.items():
        label = comment.split(".")[-1]
        if (page_module, label) not in listed:
            others[f"{page_module}.{label}"] += count
    if others:
        lines.append("")
        lines.append(f"{'other cover property':<40} {'count':>10}")
        lines.extend(f"{name:<40} {count:>10}" for name, count in sorted(others.items()))

    # EXCLUSIONS AND MISSED POINTS
    lines.append("")
    lines.append("exclusions:")
    for pattern, lines_range, kinds, reason in rules:
        lines.append(f"  {pattern} {lines_range} {kinds}: {reason}")
    for unit in failed:
        lines.append(f"first uncovered points of {unit}:")
        lines.extend("  " + item for item in sorted(missed[unit])[:args.uncovered])

    lines.append("")
    lines.append(f"sources without points and without an exclusion: {', '.join(unbuilt) if unbuilt else 'none'}")
    lines.append(f"units below {TARGET:.0f} %: {', '.join(failed) if failed else 'none'}")
    lines.append(f"cover points not met: {', '.join(unmet) if unmet else 'none'}")
    with open(args.out, "w", encoding="utf-8") as out:
        out.write("\n".join(lines) + "\n")
    return 1 if failed or unmet or unbuilt else 0


if __name__ == "__main__":
    sys.exit(main())
