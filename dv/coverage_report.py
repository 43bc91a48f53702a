#!/usr/bin/env python3
import os
import re
import sys

GOAL = 90
WAIVERS = "dv/coverage_waivers.txt"
PLAN = "doc/test_plan.rst"


def percent(hit, total):
    return f"{100 * hit / total:.1f}" if total else "100.0"


def figures(lines_hit, lines, branches_hit, branches):
    return (f"{lines_hit:8d}/{lines:<5d} {percent(lines_hit, lines):>5s}% "
            f"{branches_hit:8d}/{branches:<5d} {percent(branches_hit, branches):>5s}%")


def project_path(path, folder):
    at = path.find(folder)
    return path[at:] if at == 0 or (at > 0 and path[at - 1] == "/") else ""


def main(build, result, steps):
    reasons = [", a build or test step failed"] if steps != "0" else []

    # units, from the file lists of the bridge
    units, unit_of = [], {}
    for name in open("rtl/gdv.f").read().split():
        if name.endswith(".f"):
            units.append(name[:-2])
            unit_of.update((f"rtl/{file}", name[:-2]) for file in open(f"rtl/{name}").read().split())
        elif name.endswith(".sv"):
            unit_of[f"rtl/{name}"] = "top"
    units += ["top", "other"]

    # waivers: file, line or range, reason
    waivers, bad, used = [], "", set()
    for text in open(WAIVERS):
        words = text.split() + [""]
        if not words[0] or words[0].startswith("#"):
            continue
        bounds = re.findall(r"\d+", words[1]) or ["0"]
        waivers.append((words[0], int(bounds[0]), int(bounds[-1])))
        if len(words) < 4 or not re.fullmatch(r"\d+(-\d+)?", words[1]):
            bad += f" {words[0]}:{words[1]}"

    def waived(file, line):
        for index, (name, first, last) in enumerate(waivers):
            if name == file and first <= line <= last:
                used.add(index)
                return True
        return False

    # every passed run must have left its points
    passed, missing = set(), ""
    for name in sorted(os.listdir(os.path.join(build, "results"))):
        for words in (text.split() for text in open(os.path.join(build, "results", name))):
            if words[:1] != ["PASS"]:
                continue
            if name == "top.txt":
                passed.add(words[1])
                point_file = f"top_{words[1]}_{words[2][5:]}_0.dat"
            else:
                point_file = f"{words[1]}_{words[2][5:]}.dat"
            path = os.path.join(build, "data", point_file)
            if not os.path.exists(path) or os.path.getsize(path) == 0:
                missing += " " + point_file

    # points, keyed by source location and hit when any instance hits them
    lines, branches, properties = {}, {}, {}
    waived_lines, waived_branches, waived_hit = set(), set(), set()
    for text in open(os.path.join(build, "merged.dat")):
        match = re.match(r"C '(.*)' (\d+)$", text)
        if not match:
            continue
        key = dict(item.split("\2", 1) for item in match.group(1).split("\1") if item)
        hit = int(match.group(2)) > 0
        file = project_path(key["f"], "rtl/")
        if key["page"].startswith("v_user"):
            file = file or project_path(key["f"], "dv/checkers/")
            if file:
                name = f"{file}:{key['l']} {key['o']}"
                properties[name] = properties.get(name, False) or hit
            continue
        if not file or not re.match(r"v_(line|branch)", key["page"]):
            continue
        lines.setdefault(file, {})
        branches.setdefault(file, {})

        if key["page"].startswith("v_branch") or key["o"] in ("case", "elsif"):
            point = (int(key["l"]), key["n"], key["o"])
            if waived(file, point[0]):
                waived_branches.add((file, point))
                if hit:
                    waived_hit.add(f"{file}:{point[0]}")
            else:
                branches[file][point] = branches[file].get(point, False) or hit

        for span in filter(None, key.get("S", "").split(",")):
            bounds = span.split("-")
            for line in range(int(bounds[0]), int(bounds[-1]) + 1):
                if waived(file, line):
                    waived_lines.add((file, line))
                    if hit:
                        waived_hit.add(f"{file}:{line}")
                else:
                    lines[file][line] = lines[file].get(line, False) or hit

    # points never hit
    uncovered = [(file, line, "line") for file in lines for line, hit in lines[file].items() if not hit]
    uncovered += [(file, line, f"branch {kind}") for file in branches
                  for (line, _, kind), hit in branches[file].items() if not hit]
    with open(os.path.join(build, "uncovered.txt"), "w") as handle:
        handle.writelines(f"{file}:{line} {kind}\n" for file, line, kind in sorted(uncovered))

    # per file, per unit and in total
    totals = {}
    rows = []
    for file in lines:
        counts = (sum(lines[file].values()), len(lines[file]), sum(branches[file].values()), len(branches[file]))
        unit = unit_of.get(file, "other")
        totals[unit] = [total + count for total, count in zip(totals.get(unit, [0] * 4), counts)]
        rows.append(f"{unit:10s} {file:34s} {figures(*counts)}")
    total = [sum(counts[index] for counts in totals.values()) for index in range(4)]
    line_rate, branch_rate = percent(*total[:2]), percent(*total[2:])
    report = [f"{'unit':10s} {'file':34s} {'lines':>18s} {'branches':>18s}"] + sorted(rows)
    report += ["", f"{'unit':45s} {'lines':>18s} {'branches':>18s}"]
    report += [f"{unit:45s} {figures(*totals[unit])}" for unit in units if unit in totals]
    report.append(f"{'total':45s} {figures(*total)}")
    report.append(f"waived: {len(waived_lines)} lines, {len(waived_branches)} branches")
    report += [f"waiver matches no point: {file} {first}-{last}"
               for index, (file, first, last) in enumerate(waivers) if index not in used]
    report += [f"waived but hit: {name}" for name in sorted(waived_hit)]

    # cover properties, and the test plan's cover points by the tests that reach them
    report += [f"cover property never hit: {name}" for name in sorted(properties) if not properties[name]]
    if properties:
        report.append(f"cover properties: {sum(properties.values())} of {len(properties)} hit")
    points = reached = 0
    missed = ""
    section = False
    name = None
    for text in open(PLAN).read().split("\n"):
        section = text.startswith("Cover points") or (section and not re.match(r"[A-Z][a-z]", text))
        if section and text.startswith("   * - "):
            name = text[7:]
        elif section and text.startswith("     - ") and name not in (None, "Cover point"):
            tests = re.sub(r"\([^)]*\)", "", text[7:]).rstrip()
            points += 1
            if passed & set(re.split(r"[ ,]+", tests)):
                reached += 1
            else:
                missed += f"\ncover point without a passing test: {name} ({tests})"
            name = None
    report.append(f"test plan cover points: {reached} of {points} reached by a passing test{missed}")
    with open(os.path.join(build, "summary.txt"), "w") as handle:
        handle.write("\n".join(report) + "\n")
    print("\n".join(report))

    # verdict
    reasons += [", no coverage data from" + missing] if missing else []
    reasons += [", no rtl coverage data"] if total[1] == 0 else []
    reasons += [f", lines under {GOAL}%"] if float(line_rate) < GOAL else []
    reasons += [f", branches under {GOAL}%"] if float(branch_rate) < GOAL else []
    reasons += [", waiver without a line or reason:" + bad] if bad else []
    reasons += [", waiver matches no point"] if len(used) < len(waivers) else []
    reasons += [", no cover property data"] if not properties else []
    reasons += [", cover property never hit"] if not all(properties.values()) else []
    reasons += [", test plan cover point not reached"] if reached < points or points == 0 else []
    with open(result, "w") as handle:
        verdict = "FAIL" if reasons else "PASS"
        handle.write(f"{verdict} coverage: lines {line_rate}%, branches {branch_rate}%{''.join(reasons)}\n")
    return 1 if reasons else 0


if __name__ == "__main__":
    sys.exit(main(*sys.argv[1:]))
