#!/usr/bin/env python3
"""Decodes every pcap file in a test's output folder with tshark (one call per file) and checks it
against the manifest the testbench wrote beside it: frame count, destinations, Ethertypes, lengths,
FCS status, VL destinations."""
import glob
import os
import subprocess
import sys

TSHARK = ["tshark", "--disable-protocol", "tte", "-o", "eth.fcs:Always", "-o", "eth.check_fcs:TRUE",
          "-T", "fields", "-e", "eth.dst", "-e", "eth.type", "-e", "eth.fcs.status", "-e", "frame.len"]


def read_manifest(path):
    ct_marker, vls, frames = None, set(), []
    with open(path) as fp:
        for line in fp:
            f = line.split()
            if not f:
                continue
            if f[0] == "#":
                if f[1] == "ct_marker":
                    ct_marker = int(f[2], 16)
                elif f[1] == "vl":
                    vls.add(int(f[2], 16))
                continue
            frames.append((int(f[0], 16), int(f[1], 16), int(f[2]), int(f[3])))
    return ct_marker, vls, frames


def decode(pcap):
    out = subprocess.run(TSHARK + ["-r", pcap], capture_output=True, text=True, check=True).stdout
    rows = []
    for line in out.splitlines():
        f = line.split("\t")
        dst = int(f[0].replace(":", ""), 16) if f[0] else None  # no header left: a cut frame
        etype = int(f[1].split(",")[0], 16) if f[1] else 0
        rows.append((dst, etype, f[2], int(f[3])))
    return rows


def check(pcap, errors):
    ct_marker, vls, want = read_manifest(pcap[:-len(".pcap")] + ".txt")
    if not pcap.endswith("_tx.pcap"):
        ct_marker = None  # stimulus may carry unknown VLs on purpose; the block's output may not
    got = decode(pcap)
    name = os.path.basename(pcap)
    if len(got) != len(want):
        errors.append(f"{name}: tshark decodes {len(got)} frames, the testbench wrote {len(want)}")
    for i, (g, w) in enumerate(zip(got, want)):
        dst, etype, fcs, length = g
        if dst is None:  # under 18 bytes tshark takes the last 4 as FCS and decodes no header
            if w[3] >= 18 or length != w[3]:
                errors.append(f"{name} frame {i + 1}: tshark decodes no header in {length} bytes, "
                              f"written {w[3]} bytes")
            continue
        if dst != w[0] or etype != w[1] or length != w[3]:
            errors.append(f"{name} frame {i + 1}: tshark {dst:012x} {etype:04x} {length}, "
                          f"written {w[0]:012x} {w[1]:04x} {w[3]}")
        if fcs != ("1" if w[2] else "0") and not (fcs == "" and w[3] < 18):  # no room for an FCS
            errors.append(f"{name} frame {i + 1}: FCS status {fcs or 'none'}, expected "
                          f"{'good' if w[2] else 'bad'}")
        if ct_marker is not None and dst >> 16 == ct_marker and (dst & 0xFFFF) not in vls:
            if etype != 0x891D:
                errors.append(f"{name} frame {i + 1}: VL destination {dst & 0xFFFF:04x} not configured")
    return len(got)


def main():
    args = [a for a in sys.argv[1:] if not a.startswith("--")]
    nonempty = "--nonempty" in sys.argv  # the tests of the pcap path itself need frames in each file
    outdir = args[0]
    pcaps = sorted(glob.glob(os.path.join(outdir, "*.pcap")))
    errors = []
    if not pcaps:
        errors.append(f"no pcap files in {outdir}")
    total = {}
    for p in pcaps:
        try:
            total[os.path.basename(p)] = check(p, errors)
        except (OSError, subprocess.CalledProcessError, ValueError, IndexError) as e:
            errors.append(f"{p}: {e}")
    for name, n in total.items():
        print(f"pcap {name}: {n} frames")
    if nonempty and any(n == 0 for n in total.values()):
        errors.append("a pcap file holds no frame")
    for e in errors[:40]:
        print("pcap check:", e)
    print(f"pcap check: {len(pcaps)} files, {len(errors)} errors")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
