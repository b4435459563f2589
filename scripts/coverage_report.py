#!/usr/bin/env python3
# ============================================================================
# coverage_report.py : RTL line, branch and cover-point coverage
# ============================================================================

import argparse
import collections
import fnmatch
import re
import sys

parser = argparse.ArgumentParser()
parser.add_argument("data")
parser.add_argument("--waivers", required=True)
parser.add_argument("--sources", nargs="+", required=True)
parser.add_argument("--target", type=float, required=True)
parser.add_argument("--misses", required=True)
parser.add_argument("--top-runs", type=int, required=True)
parser.add_argument("--no-cover-points", action="store_true")
arguments = parser.parse_args()

# ----------------------------------------------------------------------------
# Waivers
# ----------------------------------------------------------------------------

# A line reads: file, line or range, kind (line, branch or all), reason.
waivers = []
failed = False
with open(arguments.waivers) as waiver_file:
    for number, text in enumerate(waiver_file, 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split(None, 3)
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", fields[1]) if len(fields) > 1 else None
        if len(fields) < 4 or not match or fields[2] not in ("line", "branch", "all"):
            print(f"coverage: unparsed waiver at {arguments.waivers}:{number}")
            failed = True
            continue
        first = int(match.group(1))
        last = int(match.group(2) or first)
        waivers.append([fields[0], first, last, fields[2], fields[3], 0])


def waiver_of(path, line, kind):
    for waiver in waivers:
        if (fnmatch.fnmatch(path, waiver[0]) and waiver[1] <= line <= waiver[2]
                and waiver[3] in (kind, "all")):
            return waiver
    return None


# A coverage_off pragma in the RTL needs a reason on its line.
for path in arguments.sources:
    with open(path, errors="replace") as source:
        for number, text in enumerate(source, 1):
            reason = text.split("coverage_off", 1)[1] if "coverage_off" in text else None
            if reason is not None and len(re.sub(r"[*/]", " ", reason).split()) < 3:
                print(f"coverage: coverage_off without a reason at {path}:{number}")
                failed = True

# ----------------------------------------------------------------------------
# Points
# ----------------------------------------------------------------------------

# Points of one source line are merged over instances, builds and tests.
counts = collections.defaultdict(int)
user = collections.defaultdict(int)
with open(arguments.data, errors="replace") as data_file:
    for text in data_file:
        match = re.match(r"C '(.*)' (\d+)$", text.rstrip("\n"))
        if not match:
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")
                      if "\x02" in item)
        kind = fields.get("t", "")
        path = fields.get("f", "")
        place = (path, int(fields.get("l", 0)), fields.get("n", ""))
        if kind == "line":
            # A block point stands for each source line that it lists.
            for span in (fields.get("S") or fields.get("l", "0")).split(","):
                first, _, last = span.partition("-")
                for line in range(int(first), int(last or first) + 1):
                    counts[("line", path, line, "", "")] += int(match.group(2))
        elif kind == "branch":
            key = (kind,) + place + (fields.get("o", ""),)
            counts[key] += int(match.group(2))
        elif kind in ("user", "covergroup"):
            name = fields.get("h", "") if kind == "covergroup" else fields.get("o", "")
            user[(path, name)] += int(match.group(2))

# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------

totals = {kind: [0, 0, 0] for kind in ("line", "branch")}
per_file = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
misses = []
for (kind, path, line, column, comment), count in sorted(counts.items()):
    if path not in arguments.sources:
        continue
    waiver = waiver_of(path, line, kind)
    if waiver:
        waiver[5] += 1
        totals[kind][2] += 1
        continue
    totals[kind][0] += count > 0
    totals[kind][1] += 1
    per_file[path][kind][0] += count > 0
    per_file[path][kind][1] += 1
    if count == 0:
        misses.append(f"{path}:{line}:{column}\t{kind}\t{comment}")

with open(arguments.misses, "w") as miss_file:
    miss_file.write("\n".join(misses) + ("\n" if misses else ""))


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


print(f"{'file':<34} {'lines':>13} {'branches':>13}")
for path in arguments.sources:
    # A top-level run holds every point of the design, so a file that it
    # leaves without points has none.
    if path not in per_file:
        print(f"{path:<34} {'none':>13} {'none':>13}")
        continue
    cells = []
    for kind in ("line", "branch"):
        hit, total = per_file[path][kind]
        cells.append(f"{percent(hit, total):5.1f}% {hit:>3}/{total:<3}" if total else f"{'-':>13}")
    print(f"{path:<34} {cells[0]:>13} {cells[1]:>13}")

print()
if arguments.top_runs == 0:
    print("no top-level run passed, so the design was measured in parts only")
    failed = True
print(f"{'kind':<14} {'covered':>8} {'points':>7} {'waived':>7} {'percent':>8} {'target':>7}  result")
for kind in ("line", "branch"):
    hit, total, waived = totals[kind]
    result = "pass" if total and percent(hit, total) >= arguments.target else "FAIL"
    failed |= result == "FAIL"
    print(f"{kind:<14} {hit:>8} {total:>7} {waived:>7} {percent(hit, total):>7.1f}% "
          f"{arguments.target:>6.0f}%  {result}")

hit = sum(1 for count in user.values() if count > 0)
if arguments.no_cover_points:
    # A block whose test plan lists no cover points must record none.
    result = "none" if not user else "FAIL"
    failed |= result == "FAIL"
    print(f"{'cover points':<14} {hit:>8} {len(user):>7} {0:>7} {'-':>8} {'-':>7}  {result}")
    for path, name in sorted(user):
        print(f"  cover point outside the test plan: {name} ({path})")
else:
    result = "pass" if user and hit == len(user) else "FAIL"
    failed |= result == "FAIL"
    print(f"{'cover points':<14} {hit:>8} {len(user):>7} {0:>7} "
          f"{percent(hit, len(user)):>7.1f}% {100:>6}%  {result}")
    missed = [f"{name} ({path})" for (path, name), count in sorted(user.items()) if count == 0]
    for name in missed[:10]:
        print(f"  cover point never hit: {name}")
    if len(missed) > 10:
        print(f"  and {len(missed) - 10} more cover points never hit")
    if not user:
        print("  no cover point was recorded")

for waiver in waivers:
    if waiver[5] == 0:
        print(f"coverage: waiver matches no point: {waiver[0]} {waiver[1]}")
        failed = True

sys.exit(1 if failed else 0)
