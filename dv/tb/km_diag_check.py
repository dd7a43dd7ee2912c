#!/usr/bin/env python3
"""Decodes the diagnostic frames in a test's transmit pcap files with tshark and checks them:
on every channel of the mask at least three, broadcast from the station address, one period
apart, format 1, NUM_CH, and the integration cycle advancing by the period."""
import glob
import os
import subprocess
import sys

TSHARK = ["tshark", "-o", "eth.fcs:Always", "-Y", "eth.type == 0x88b5", "-T", "fields",
          "-e", "frame.time_epoch", "-e", "eth.dst", "-e", "eth.src", "-e", "data.data"]
STATION = "02:00:00:00:00:01"


def main():
    outdir, test, mask, period_ns, num_ch = (sys.argv[1], sys.argv[2], int(sys.argv[3], 0),
                                             float(sys.argv[4]), int(sys.argv[5]))
    period_ic = int(sys.argv[6])
    errors = []
    for ch in range(num_ch):
        pcap = os.path.join(outdir, f"{test}_ch{ch}_tx.pcap")
        if not os.path.exists(pcap):
            errors.append(f"{pcap}: missing")
            continue
        out = subprocess.run(TSHARK + ["-r", pcap], capture_output=True, text=True, check=True)
        rows = [line.split("\t") for line in out.stdout.splitlines() if line]
        print(f"diag check: ch{ch}: tshark decodes {len(rows)} diagnostic frames")
        if not mask >> ch & 1:
            if rows:
                errors.append(f"ch{ch}: {len(rows)} diagnostic frames outside the mask")
            continue
        if len(rows) < 3:
            errors.append(f"ch{ch}: {len(rows)} diagnostic frames, at least 3 expected")
        prev = None
        for i, (t, dst, src, data) in enumerate(rows):
            payload = bytes.fromhex(data.replace(":", ""))
            if dst != "ff:ff:ff:ff:ff:ff" or src != STATION:
                errors.append(f"ch{ch} frame {i}: {dst} from {src}")
            if len(payload) < 28 + 16 * num_ch or payload[0] != 1 or payload[6] != num_ch:
                errors.append(f"ch{ch} frame {i}: payload {payload[:8].hex()} ({len(payload)} bytes)")
                continue
            ic = int.from_bytes(payload[24:28], "big")
            t_ns = float(t) * 1e9
            if prev:
                gap = t_ns - prev[0]
                if abs(gap - period_ns) > 0.2 * period_ns:
                    errors.append(f"ch{ch} frame {i}: {gap:.0f} ns after the previous one, period "
                                  f"{period_ns:.0f} ns")
                if ic - prev[1] != period_ic:
                    errors.append(f"ch{ch} frame {i}: integration cycle {prev[1]} then {ic}")
            prev = (t_ns, ic)
    for e in errors[:40]:
        print("diag check:", e)
    print(f"diag check: {len(errors)} errors")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
