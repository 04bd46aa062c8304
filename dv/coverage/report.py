#!/usr/bin/env python3
# Coverage report of the merged run data

import glob
import re
import sys

TARGET = 90.0
ARMS = ("if", "else", "elsif", "case", "cond_then", "cond_else")


def fail(message):
    print(f"coverage: {message}")
    sys.exit(1)


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="strict") as data:
        for number, text in enumerate(data, 1):
            if number == 1 and text.startswith("# SystemC::Coverage"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)\n?", text)
            if not match:
                fail(f"{path}:{number}: line not understood")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def read_exclusions(path):
    rows = {}
    with open(path, encoding="utf-8") as table:
        for number, text in enumerate(table, 1):
            if number == 1 or not text.strip():
                continue
            cells = text.rstrip("\n").split("\t")
            kinds = ("line", "branch", "bin", "file") + tuple(f"branch:{arm}" for arm in ARMS)
            if len(cells) != 4 or cells[2] not in kinds or not cells[3]:
                fail(f"{path}:{number}: want file, line or range, kind and reason")
            first, _, last = cells[1].partition("-")
            lines = range(int(first), int(last or first) + 1) if first.isdigit() else [cells[1]]
            for line in lines:
                rows[(cells[0], str(line), cells[2])] = number
    return rows


def read_known(path):
    rows = {}
    with open(path, encoding="utf-8") as table:
        for number, text in enumerate(table, 1):
            if number == 1 or not text.strip():
                continue
            cells = text.rstrip("\n").split("\t")
            if len(cells) != 3 or cells[1] not in ("file", "bin") or not cells[2]:
                fail(f"{path}:{number}: want file or covergroup bin, kind and reason")
            rows[(cells[0], cells[1])] = number
    return rows


def main(merged, exclusions_path, missed_path, known_path):
    points = read_points(merged)
    exclusions = read_exclusions(exclusions_path)
    known = read_known(known_path)
    known_used = set()
    used = set()
    missed = []
    failed = False

    # Line and branch points of each RTL file, summed over instances and testbenches
    files = {}
    for point in points:
        if point.get("t") not in ("line", "branch") or "/rtl/" not in "/" + point.get("f", ""):
            continue
        name = "rtl/" + point["f"].split("rtl/", 1)[1]
        keys = []
        if point["t"] == "branch" or point.get("o") != "block":
            keys.append(("branch", point["l"], point.get("n"), point.get("o")))
        if point["t"] == "line":
            for span in point.get("S", point["l"]).split(","):
                first, _, last = span.partition("-")
                for line in range(int(first), int(last or first) + 1):
                    keys.append(("line", str(line), "", "statement"))
        for key in keys:
            files.setdefault(name, {}).setdefault(key, 0)
            files[name][key] += point["count"]

    # Every RTL file must have been compiled into a coverage build
    print(f"{'file':44} {'lines':>16} {'branches':>16}  excluded  result")
    for name in sorted(glob.glob("rtl/**/*.sv", recursive=True)):
        if name not in files:
            if (name, "-", "file") in exclusions:
                used.add(exclusions[(name, "-", "file")])
                print(f"{name:44} {'no statements':>34}  {'':8}  excluded")
                continue
            print(f"{name:44} {'no coverage data':>34}  {'':8}  FAIL")
            failed = True
            continue
        totals = {"line": [0, 0], "branch": [0, 0]}
        excluded = 0
        reached_excluded = False
        result = "pass"
        for (kind, line, _column, arm), count in sorted(files[name].items(),
                                                       key=lambda item: int(item[0][1])):
            rule = next((key for key in ((name, line, f"{kind}:{arm}"), (name, line, kind))
                         if key in exclusions), None)
            if rule:
                used.add(exclusions[rule])
                excluded += 1
                if count:
                    print(f"{name}:{line}: excluded {kind} was reached")
                    reached_excluded = True
                    result = "FAIL"
                continue
            totals[kind][1] += 1
            if count:
                totals[kind][0] += 1
            else:
                missed.append(f"{name}:{line}: {kind} {arm} not reached")
        shown = []
        for kind in ("line", "branch"):
            hit, total = totals[kind]
            percent = 100.0 * hit / total if total else 100.0
            shown.append(f"{hit}/{total} {percent:5.1f}%")
            if percent < TARGET:
                result = "FAIL"
        # A shortfall listed in the known issues is shown, and does not fail the report
        if result == "FAIL" and not reached_excluded and (name, "file") in known:
            known_used.add(known[(name, "file")])
            result = "known gap"
        failed |= result == "FAIL"
        print(f"{name:44} {shown[0]:>16} {shown[1]:>16}  {excluded:8}  {result}")

    # Covergroup bins of the top-level testbench
    bins = {}
    for point in points:
        if point.get("t") == "covergroup":
            name = point["h"].replace("__vlAnonCG_", "")
            bins[name] = bins.get(name, 0) + point["count"]
    if not bins:
        fail("no covergroup data in the merged file")
    bins_hit = 0
    bins_excluded = 0
    for name, count in sorted(bins.items()):
        group, _, bin_name = name.partition(".")
        if (group, bin_name, "bin") in exclusions:
            used.add(exclusions[(group, bin_name, "bin")])
            bins_excluded += 1
            if count:
                print(f"{name}: excluded bin was hit")
                failed = True
        elif count:
            bins_hit += 1
        elif (name, "bin") in known:
            known_used.add(known[(name, "bin")])
            missed.append(f"{name}: bin not hit, listed as a known gap")
        else:
            missed.append(f"{name}: bin not hit")
            failed = True
    print(f"covergroup bins: {bins_hit} of {len(bins)} hit, {bins_excluded} excluded")

    for number in sorted(set(exclusions.values()) - used):
        print(f"{exclusions_path}:{number}: exclusion matches no point")
        failed = True
    for number in sorted(set(known.values()) - known_used):
        print(f"{known_path}:{number}: known gap is closed or matches nothing, remove it")
        failed = True
    with open(missed_path, "w", encoding="utf-8") as listing:
        listing.write("\n".join(missed) + "\n")
    print(f"{len(missed)} points not reached and not excluded, listed in {missed_path}")
    print("coverage: " + ("FAILED" if failed else "passed"))
    return 1 if failed else 0


if __name__ == "__main__":
    if len(sys.argv) != 5:
        fail("usage: report.py MERGED_DATA EXCLUSIONS MISSED_LIST KNOWN_GAPS")
    sys.exit(main(*sys.argv[1:]))
