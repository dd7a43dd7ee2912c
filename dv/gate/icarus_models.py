#!/usr/bin/env python3
"""Copies of the dv/macro models for Icarus, which does not parse concurrent assertions: each
'assert property (@(posedge clk) [a |->] b) else $error(...);' becomes the same check on that
edge as an immediate if. usage: icarus_models.py <files.f> <out dir>; prints the copies' paths."""
import os
import re
import sys

ASSERT_RE = re.compile(
    r"assert property \(@\(posedge (\w+)\)\s*(.*?)\)\s*else\s*(\$error\(.*?\));", re.S)
ISUNKNOWN_CONCAT_RE = re.compile(r"\$isunknown\(\{([^{}]*)\}\)")


def split_isunknown(expr):
    """$isunknown({a, b}) as $isunknown(a) || $isunknown(b): Icarus 13 scans the whole last
    32-bit word of the value, and for a concatenation the bits above its width are not always
    zero, so a known write can read as unknown. Each operand here is a whole port."""
    def one_each(m):
        parts = [p.strip() for p in m.group(1).split(",")]
        return "(" + " || ".join(f"$isunknown({p})" for p in parts) + ")"
    return ISUNKNOWN_CONCAT_RE.sub(one_each, expr)


def immediate(m):
    clk, prop, action = m.group(1), " ".join(m.group(2).split()), m.group(3)
    prop = split_isunknown(prop)
    if "|->" in prop:
        cond, check = (s.strip() for s in prop.split("|->"))
        return f"always @(posedge {clk}) if (({cond}) && !({check})) {action};"
    return f"always @(posedge {clk}) if (!({prop})) {action};"


def main():
    files_f, out = sys.argv[1], sys.argv[2]
    os.makedirs(out, exist_ok=True)
    for line in open(files_f):
        src = line.strip()
        if not src or src.startswith("#"):
            continue
        text = open(src).read()
        # the label of a converted assertion is dropped with it
        text = re.sub(r"\w+\s*:\s*\n\s*(?=assert property)", "", text)
        text, count = ASSERT_RE.subn(immediate, text)
        if "assert property" in text:
            sys.exit(f"icarus_models.py: an assertion in {src} is not in the expected form")
        if ISUNKNOWN_CONCAT_RE.search(text):
            sys.exit(f"icarus_models.py: $isunknown of a concatenation left in {src}")
        dst = os.path.join(out, os.path.basename(src))
        with open(dst, "w") as f:
            f.write(f"// Icarus copy of {src} by dv/gate/icarus_models.py ({count} assertions "
                    "as immediate checks)\n" + text)
        print(dst)


if __name__ == "__main__":
    main()
