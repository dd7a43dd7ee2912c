#!/usr/bin/env python3
"""Writes pause_sweep_<rate>.txt: bursts of BE frames of 64-117 bytes written back to back, each
met by a PAUSE whose end at the receive pins steps across the burst's decisions; the channels
take turns (scapy)."""
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from gen_cases import PEER, STATION, pause_frame  # noqa: E402
from pause_case import (BOUND_NS, BYTE_NS, IDLE_NS, PAUSE_BYTES, pause_case,  # noqa: E402
                        pause_setup)
from scapy.all import Ether, Raw  # noqa: E402

GEN = "dv/tests/gen/gen_pause_sweep.py"
WIRE_EXTRA = 8 + 4 + 12  # preamble, FCS, IFG
# The hold (quanta x 512 bit times) outlasts the bound: 3 quanta at 1G and 100M, 16 at 10G.
QUANTA = {"10G": 16, "1G": 3, "100M": 3}
# A burst of three host frames (destination through payload) of 113, 18 and 113 bytes: 117, 64
# and 117 bytes on the wire, the short one padded by the MAC, so the third frame, decided
# behind it, has a whole frame and the first one's tail ahead of it in the path.
BURST = (113, 18, 113)
# rate: PAUSE ends swept, relative to the third frame's predicted start less the bound: coarse
# (first, last, step ns) across the burst, fine where that frame is decided
SWEEP = {
    "1G": ((-2000, 400, 240), (-600, 80, 16)),
    "100M": ((-20000, 4000, 2400), (-1800, 200, 160)),
    "10G": ((-200, 40, 24), (-80, 8, 2)),
}


def host_frame(length, rng):
    hdr = bytes(Ether(dst=PEER, src=STATION, type=0x88B5))
    return hdr + bytes(Raw(bytes(rng.randrange(256) for _ in range(length - len(hdr)))))


def wire_ns(rate, host_bytes):
    return (max(60, host_bytes) + WIRE_EXTRA) * BYTE_NS[rate]


def gen_pause_sweep(rate):
    rng = random.Random(f"pause_sweep_{rate}")
    c = pause_case(f"pause_sweep_{rate.lower()}", f"PAUSE at {rate} swept across BE decisions: "
                   "last BE start after its end", GEN)
    pause_setup(c, rate)
    byte = BYTE_NS[rate]
    third = IDLE_NS[rate] + wire_ns(rate, BURST[0]) + wire_ns(rate, BURST[1])
    burst_ns = sum(wire_ns(rate, n) for n in BURST)
    period = round(burst_ns + QUANTA[rate] * 64 * byte + 2 * BOUND_NS[rate] + 20 * byte)
    offsets = [third - BOUND_NS[rate] + d for lo, hi, step in SWEEP[rate]
               for d in range(lo, hi + 1, step)]
    t = 2000 + max(0, round(PAUSE_BYTES * byte - min(offsets)))  # no PAUSE before time 0
    for k, off in enumerate(offsets):
        ch = k % 2  # the channels take turns, half a period apart
        for n in BURST:
            c.host_frame("be", 1 << ch, t, host_frame(n, rng))
        c.net_frame(ch, t + round(off - PAUSE_BYTES * byte), pause_frame(QUANTA[rate]))
        t += period // 2
    for ch in range(2):  # a frame after the last hold
        c.host_frame("be", 1 << ch, t + period, host_frame(BURST[0], rng))
    c.opt("max_cycles", (t + 10 * period + 200000) // 2)  # watchdog only: room for slow releases
    c.write()


if __name__ == "__main__":
    for r in SWEEP:
        gen_pause_sweep(r)
