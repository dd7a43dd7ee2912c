#!/usr/bin/env python3
"""Figures of make coverage from the merged Verilator coverage.dat: RTL line and branch points
after the waivers of dv/coverage_waivers.txt, the SVA cover properties, and the model's verdicts."""
import argparse
import fnmatch
import os
import re
import sys

TARGET = 90.0
ARM_KINDS = ("if", "else", "elsif", "case")  # decision arms among Verilator's line points
# cover points of the verification plan counted by the model (dv/tb/km_tb.c prints them)
MODEL_RX = ("deliver fcs runt oversize phy_err pause pcf pcf_drop unknown_vl addr mfs tt_window "
            "bag integrity redundant").split()
MODEL_TX = "ok bad_vl bad_class disabled mfs bad_dest pcf_eth too_long no_chan".split()
MODEL_SEEN = "tt rc be pcf aborted".split()  # frames seen on transmit per channel
MODEL_CHANNELS = 3  # flight


def read_points(path):
    """Coverage points of a verilator_coverage file, as (fields, count)."""
    points = []
    line_re = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="latin-1") as f:
        for line in f:
            m = line_re.match(line.rstrip("\n"))
            if not m:
                continue
            fields = {}
            for item in m.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            points.append((fields, int(m.group(2))))
    return points


def read_waivers(path):
    waivers = []
    with open(path) as f:
        for number, line in enumerate(f, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            parts = line.split(None, 2)
            if len(parts) < 3:
                sys.exit(f"{path}:{number}: want <file pattern> <lines|all> <reason>")
            pattern, span, reason = parts
            if span == "all":
                first, last = 0, 1 << 30
            else:
                m = re.fullmatch(r"(\d+)(?:-(\d+))?", span)
                if not m:
                    sys.exit(f"{path}:{number}: bad line range {span}")
                first, last = int(m.group(1)), int(m.group(2) or m.group(1))
            waivers.append({"where": f"{path}:{number}", "pattern": pattern, "first": first,
                            "last": last, "reason": reason, "points": 0})
    return waivers


def waiver_of(waivers, fname, line):
    for w in waivers:
        if fnmatch.fnmatch(fname, w["pattern"]) and w["first"] <= line <= w["last"]:
            return w
    return None


def line_ranges(lines):
    """1 2 3 7 -> 1-3 7"""
    out = []
    for n in lines:
        if out and n <= out[-1][1] + 2:
            out[-1][1] = n
        else:
            out.append([n, n])
    return " ".join(f"{a}-{b}" if a != b else str(a) for a, b in out)


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--merged", required=True)
    ap.add_argument("--waivers", required=True)
    ap.add_argument("--known-issues", required=True)
    ap.add_argument("--build", required=True)
    ap.add_argument("--missing", default="", help="file naming tests without coverage data")
    ap.add_argument("tests", nargs="*")
    args = ap.parse_args()

    waivers = read_waivers(args.waivers)
    known = open(args.known_issues).read()
    failed = []

    # one point per source location (file, line, column, kind): hit if any instance or test hit it
    code = {}
    covers = {}
    for fields, count in read_points(args.merged):
        kind = fields.get("t")
        fname = fields.get("f", "")
        line = int(fields.get("l", 0))
        if kind == "user":
            # one checker module per file; its parameterizations count as one cover point
            module = os.path.basename(fname).rsplit(".", 1)[0]
            key = (fname, line, module, fields.get("o", ""))
            covers[key] = covers.get(key, 0) + count
            continue
        if kind not in ("line", "branch") or not fname.startswith("rtl/"):
            continue
        key = (fname, line, fields.get("n", ""), kind, fields.get("o", ""))
        code[key] = code.get(key, 0) + count

    counted = {}
    for key, count in code.items():
        w = waiver_of(waivers, key[0], key[1])
        if w:
            w["points"] += 1
        else:
            counted[key] = count

    line_pts = {k: c for k, c in counted.items() if k[3] == "line"}
    arm_pts = {k: c for k, c in counted.items() if k[3] == "branch" or k[4] in ARM_KINDS}
    figures = []
    for name, pts in (("line", line_pts), ("branch", arm_pts)):
        hit = sum(1 for c in pts.values() if c > 0)
        pct = percent(hit, len(pts))
        figures.append((name, hit, len(pts), pct))
        print(f"coverage {name}: {pct:.1f} % ({hit} of {len(pts)} points; target {TARGET:.0f} %)")
        if pct < TARGET:
            if f"coverage {name}" in known:
                print(f"  below target, listed in {args.known_issues}")
            else:
                failed.append(f"{name} coverage {pct:.1f} % below {TARGET:.0f} %")

    for w in waivers:
        print(f"waiver {w['where']}: {w['pattern']} {w['first'] if w['first'] else 'all'}"
              f"{'' if w['first'] in (0, w['last']) else '-' + str(w['last'])}: "
              f"{w['points']} points ({w['reason']})")
        if w["points"] == 0:
            failed.append(f"waiver {w['where']} matches no coverage point")

    # largest uncovered areas, by file, so that tests can be aimed at them
    by_file = {}
    for key, count in counted.items():
        entry = by_file.setdefault(key[0], {"points": 0, "missed": 0, "lines": set()})
        entry["points"] += 1
        if count == 0:
            entry["missed"] += 1
            entry["lines"].add(key[1])
    print("files with the most missed line and branch points (missed of points; lines):")
    for fname, e in sorted(by_file.items(), key=lambda x: -x[1]["missed"])[:25]:
        if e["missed"]:
            print(f"  {fname}: {e['missed']} of {e['points']}; lines {line_ranges(sorted(e['lines']))}")

    # RTL that carries no point: packages, modules of continuous assignments only, and code that
    # no bench elaborates (the synthesis-only macro wrappers); listed, not counted
    with_points = {k[0] for k in code}
    bare = sorted(os.path.join(d, n) for d, _, names in os.walk("rtl") for n in names
                  if n.endswith(".sv") and not n.endswith("_chk.sv"))
    bare = [f for f in bare if f not in with_points]
    print(f"RTL files without a line or branch point ({len(bare)}): {' '.join(bare)}")

    # cover properties, over every instance and test
    print(f"cover properties: {sum(1 for c in covers.values() if c)} of {len(covers)} hit")
    for (fname, line, module, name), count in sorted(covers.items()):
        label = f"{module}.{name}"
        if count:
            print(f"  hit    {label} ({fname}:{line}) {count}")
        elif label in known:
            print(f"  missed {label} ({fname}:{line}), listed in {args.known_issues}")
        else:
            print(f"  missed {label} ({fname}:{line})")
            failed.append(f"cover property {label} missed")

    # the model's receive and writer verdicts, from the same runs' logs
    seen = {}
    for t in args.tests:
        log = os.path.join(args.build, t, "run.log")
        if not os.path.exists(log):
            continue
        with open(log, errors="replace") as f:
            for line in f:
                m = re.match(r"tb: seen on transmit:(.*)", line)
                if m:
                    for item in m.group(1).split(";"):
                        words = item.split()
                        for name, value in zip(words[1::2], words[2::2]):
                            if value != "0":
                                seen.setdefault(f"model.seen.{words[0]}.{name}", []).append(t)
                    continue
                m = re.match(r"tb: model (receive|writer) verdicts:(.*)", line)
                if not m:
                    continue
                side = "rx" if m.group(1) == "receive" else "tx"
                words = m.group(2).split()
                for name, value in zip(words[0::2], words[1::2]):
                    seen.setdefault(f"model.{side}.{name}", []).append(t)
    wanted = [f"model.rx.{v}" for v in MODEL_RX] + [f"model.tx.{v}" for v in MODEL_TX]
    wanted += [f"model.seen.ch{ch}.{c}" for ch in range(MODEL_CHANNELS) for c in MODEL_SEEN]
    print(f"model cover points: {sum(1 for v in wanted if v in seen)} of {len(wanted)} hit")
    for v in wanted:
        if v in seen:
            print(f"  hit    {v} ({len(seen[v])} tests, first {seen[v][0]})")
        elif v in known:
            print(f"  missed {v}, listed in {args.known_issues}")
        else:
            print(f"  missed {v}")
            failed.append(f"model cover point {v} missed")

    if args.missing and os.path.exists(args.missing):
        for line in open(args.missing):
            if line.strip():
                failed.append(line.strip())
    for f in failed:
        print(f"COVERAGE FAIL: {f}")
    print(f"coverage: {'FAIL' if failed else 'PASS'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
