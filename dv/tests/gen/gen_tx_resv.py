#!/usr/bin/env python3
"""Writes the media-reservation cases in dv/tests/cases: RESERVE entries behind runs of SHUFFLE
and PREEMPT entries under maximum-length lower frames, directed and random on fixed seeds."""
import random
import sys

from gen_cases import PEER, Case, common_regs

PEER_HEX = PEER.replace(":", "")
BYTE_PS = {"10G": 800, "1G": 8000, "100M": 80000}
MAX_WIRE = 8 + 1518 + 12  # longest frame with preamble and IFG, bytes
TT_WIRE = 8 + 64 + 12     # a 59-byte host TT frame: padded, SN, FCS


def wire_ns(rate, nbytes):
    return (nbytes * BYTE_PS[rate] + 999) // 1000


class ResvCase(Case):
    def __init__(self, name, title):
        super().__init__(name, title)
        self.lines[1] = "# written by dv/tests/gen/gen_tx_resv.py; do not edit"

    def load_be(self, mask, lo, hi, gap, end):
        self.lines.append(f"load be {mask} {PEER_HEX} {lo} {hi} {gap} {end}")


def setup(c, rate, cc, lead):
    common_regs(c, [rate, rate], ic_dur=cc)
    c.peer("es", 3, PEER)
    for i, cells in enumerate([64, 48, 72, 24, 24, 24]):  # RX keeps one maximum frame per pool
        c.reg(f"pool_limit{i}", cells)
    c.reg("lead", lead)
    c.reg("hol_timeout", 0)  # lower frames wait out the guards; none is dropped
    c.opt("bp_tx", 10)
    c.opt("rc_jitter", 500000)


def gen_hole():
    """10 Gbit/s, lead 1.3 us: per 5 us slot SHUFFLE entries at 0.50, 0.57, 0.64, 0.71 and
    0.78 us and a RESERVE entry at 0.85 us, under 1,514-byte BE frames."""
    c = ResvCase("tx_resv_hole", "RESERVE behind five SHUFFLE entries at 10 Gbit/s, 1,514-byte BE")
    cc, slot = 20000, 5000
    setup(c, "10G", cc, 1300)
    offsets = [500, 570, 640, 710, 780, 850]
    vl = 1
    for s in range(cc // slot):
        for i, off in enumerate(offsets):
            c.vl(vl + i, 0x0100 + vl + i, "tt", mask=3)
            for ch in range(2):
                c.disp(ch, s * slot + off + 40 * ch, vl + i, "reserve" if i == 5 else "shuffle")
        vl += len(offsets)
    cycles = 25
    end = cycles * cc
    c.opt("max_cycles", (end + 2000000) // 2)
    for v in range(1, vl):
        c.load("tt", v, 59, cc, 100 + 60 * v, end)
    c.load_be(3, 1514, 1514, 1400, end)  # 88 % of the line with BE alone
    c.write()


# rate: cycle, lead, clusters per cycle, cycles, BE gap (mean), RC BAG
MIX = {
    "10g": ("10G", 20000, 1300, 4, 60, 1600, 20000),
    "1g": ("1G", 160000, 13000, 3, 12, 16000, 320000),
    "100m": ("100M", 1600000, 130000, 3, 3, 160000, 3200000),
}


def mix_table(rng, rate, cc, clusters, lengths):
    """Sorted entries (offset, mode, VL): runs of SHUFFLE/PREEMPT/RESERVE entries about a TT
    frame apart, each ended by a RESERVE or PREEMPT entry up to a maximum frame later; the
    runs start a maximum frame or more into their share of the cycle."""
    entries = []
    span = cc // clusters
    max_ns = wire_ns(rate, MAX_WIRE)
    for k in range(clusters):
        t = k * span + rng.randrange(max_ns, max_ns * 3 // 2)
        run = rng.randrange(4, 8)
        for i in range(run + 1):
            vl = len(entries) + 1
            mode = rng.choice(["reserve", "preempt"]) if i == run else \
                rng.choice(["shuffle", "shuffle", "preempt", "reserve"])
            entries.append((t, mode, vl))
            tt_ns = wire_ns(rate, 8 + lengths[vl] + 5 + 12 + 8)  # with SN, FCS and lane pad
            t += tt_ns + rng.randrange(0, max_ns if i == run - 1 else tt_ns)
        assert t < (k + 1) * span, "run overruns its share of the cycle"
    return entries


def gen_mix(key, seed):
    """Random mode mixes on a fixed seed: no lower frame across a RESERVE or PREEMPT dispatch,
    each TT frame on time or only behind another TT frame, under maximum-length BE and RC."""
    rate, cc, lead, clusters, cycles, be_gap, bag = MIX[key]
    rng = random.Random(seed)
    c = ResvCase(f"tx_resv_mix_{key}", f"Random mode mixes at {rate}, seed {seed}, reservation guard")
    setup(c, rate, cc, lead)
    lengths = {v: rng.choice([59, 59, 120]) for v in range(1, 8 * clusters + 1)}
    tables = [mix_table(rng, rate, cc, clusters, lengths) for _ in range(2)]
    n = max(len(t) for t in tables)
    for v in range(1, n + 1):
        c.vl(v, 0x0100 + v, "tt", mask=3)
    for ch, table in enumerate(tables):
        for off, mode, vl in table:
            c.disp(ch, off, vl, mode)
    c.vl(40, 0x0128, "rc", mask=3, prio=1, bag=bag, jit=bag // 10)
    end = cycles * cc
    c.opt("max_cycles", (end + 4 * lead + 2000000) // 2)
    c.opt("expect_abort", 3)
    for v in range(1, n + 1):
        c.load("tt", v, lengths[v], cc, 100 + 50 * v, end)
    c.load("rc", 40, 1513, bag, 333, end)  # 1,518 bytes with SN and FCS
    c.load_be(3, 1514, 1514, be_gap, end)
    c.load_be(3, 64, 1514, 4 * be_gap, end)
    c.write()


def main():
    gen_hole()
    for seed, key in ((101, "10g"), (102, "1g"), (103, "100m")):
        gen_mix(key, seed)
    return 0


if __name__ == "__main__":
    sys.exit(main())
