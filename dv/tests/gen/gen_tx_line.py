#!/usr/bin/env python3
"""Writes transmit-line cases in dv/tests/cases: media reservation behind runs of SHUFFLE and
PREEMPT entries (directed, and random mode mixes on fixed seeds), lateness counting, the IFG of
back-to-back held frames, a BAG change at a commit, and lead against the port rate."""
import random
import sys

from gen_cases import PEER, STATION, Case, be_frame, common_regs, vl_host_frame

PEER_HEX = PEER.replace(":", "")
BYTE_PS = {"10G": 800, "1G": 8000, "100M": 80000}
MAX_WIRE = 8 + 1518 + 12  # longest frame with preamble and IFG, bytes
TT_WIRE = 8 + 64 + 12     # a 59-byte host TT frame: padded, SN, FCS
LEAD_MIN = {"10G": 126, "1G": 240, "100M": 1392}  # code 16's pipeline minimum (units/sched.rst)


def wire_ns(rate, nbytes):
    return (nbytes * BYTE_PS[rate] + 999) // 1000


class ResvCase(Case):
    def __init__(self, name, title):
        super().__init__(name, title)
        self.lines[1] = "# written by dv/tests/gen/gen_tx_line.py; do not edit"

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
            c.vl(vl + i, 0x0100 + vl + i, "tt", mask=3, mfs=64)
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
    "100m": ("100M", 1600000, 130000, 3, 2, 200000, 3200000),
}


def mix_table(rng, rate, cc, clusters, lengths):
    """Sorted entries (offset, mode, VL): runs of mostly SHUFFLE entries about a TT frame apart,
    each ended by a RESERVE or PREEMPT entry up to a maximum frame later; the runs start a
    maximum frame or more into their share of the cycle."""
    entries = []
    span = cc // clusters
    max_ns = wire_ns(rate, MAX_WIRE)
    for k in range(clusters):
        t = k * span + rng.randrange(max_ns, max_ns * 3 // 2)
        run = rng.randrange(5, 9)
        for i in range(run + 1):
            vl = len(entries) + 1
            mode = rng.choice(["reserve", "reserve", "preempt"]) if i == run else \
                rng.choice(["shuffle"] * 6 + ["preempt"] * 2 + ["reserve"] * 2)
            entries.append((t, mode, vl))
            tt_ns = wire_ns(rate, 8 + lengths[vl] + 5 + 12 + 8)  # with SN, FCS and lane pad
            t += tt_ns + rng.randrange(0, max_ns if i == run - 1 else tt_ns)
        assert t < (k + 1) * span, "run overruns its share of the cycle"
    assert len(entries) <= 32, "more entries than the bench table holds"
    return entries


def gen_mix(key, seed):
    """Random mode mixes on a fixed seed: no lower frame across a RESERVE or PREEMPT dispatch,
    each TT frame on time or only behind another TT frame, under maximum-length BE and RC."""
    rate, cc, lead, clusters, cycles, be_gap, bag = MIX[key]
    rng = random.Random(seed)
    c = ResvCase(f"tx_resv_mix_{key}", f"Random mode mixes at {rate}, seed {seed}, reservation guard")
    setup(c, rate, cc, lead)
    lengths = {v: rng.choice([59, 59, 120]) for v in range(1, 9 * clusters + 1)}
    tables = [mix_table(rng, rate, cc, clusters, lengths) for _ in range(2)]
    n = max(len(t) for t in tables)
    for v in range(1, n + 1):  # MFS the frame's length: the free-by chain is as loose as it gets
        c.vl(v, 0x0100 + v, "tt", mask=3, mfs=lengths[v] + 5)
    for ch, table in enumerate(tables):
        for off, mode, vl in table:
            c.disp(ch, off, vl, mode)
    c.vl(40, 0x0128, "rc", mask=3, prio=1, bag=bag, jit=bag // 10)
    end = cycles * cc
    drain = max(200000, 12 * wire_ns(rate, MAX_WIRE))  # the BE backlog behind the guards
    c.opt("drain", drain)
    c.opt("max_cycles", (end + 4 * lead + 2 * drain + 2000000) // 2)
    c.opt("expect_abort", 3)
    for v in range(1, n + 1):
        c.load("tt", v, lengths[v], cc, 100 + 50 * v, end)
    c.load("rc", 40, 1513, bag, 333, end)  # 1,518 bytes with SN and FCS
    c.load_be(3, 1514, 1514, be_gap, end)
    c.load_be(3, 64, 1514, 4 * be_gap, end)
    c.write()


def gen_late():
    """Lateness counting at 1 Gbit/s: PREEMPT entries under back-to-back maximum-length BE swept
    over every phase of the frames (the cycle is not a multiple of a frame time), so some aborts
    come too late to cut; a RESERVE entry 200 ns behind a SHUFFLE entry, late behind it when a
    lower frame delayed the SHUFFLE frame; SHUFFLE frames late behind lower frames."""
    c = ResvCase("tx_late", "Lateness: tt_late for RESERVE and PREEMPT, shuffle_late for SHUFFLE")
    cc = 97000
    setup(c, "1G", cc, 13000)
    modes = [(20000, "preempt"), (45000, "shuffle"), (45200, "reserve"), (70000, "preempt"),
             (85000, "shuffle")]
    for i, (off, mode) in enumerate(modes):
        c.vl(1 + i, 0x0100 + 1 + i, "tt", mask=3, mfs=105)
        for ch in range(2):
            c.disp(ch, off + 40 * ch, 1 + i, mode)
    cycles = 16
    end = cycles * cc
    c.opt("max_cycles", (end + 2000000) // 2)
    c.opt("expect_abort", 3)
    for i in range(len(modes)):
        c.load("tt", 1 + i, 100, cc, 500 + 100 * i, end)
    c.load_be(3, 1514, 1514, 11000, end)  # more than the line takes: always a frame waiting
    c.write()


def gen_late_cut():
    """1 Gbit/s, back-to-back 1,514-byte BE frames: PREEMPT entries one BE frame plus a TT frame
    apart, the step swept by 25 ns (ch0 -400..-25 ns, ch1 0..375 ns), so the BE frame in front
    of each ends at another phase of its dispatch, some with the abort due as the FCS goes out."""
    c = ResvCase("tx_late_cut", "Lateness behind a lower frame cut at its end")
    base = wire_ns("1G", TT_WIRE) + wire_ns("1G", 8) + wire_ns("1G", MAX_WIRE)
    n = 16
    cc = 240000
    setup(c, "1G", cc, 13000)
    for v in range(n):
        c.vl(1 + v, 0x0100 + 1 + v, "tt", mask=3, mfs=64)
    for ch, first in ((0, -400), (1, 0)):
        t = 2000
        for v in range(n):
            c.disp(ch, t, 1 + v, "preempt")
            t += base + first + 25 * v
        assert t < cc
    cycles = 4
    end = cycles * cc
    c.opt("max_cycles", (end + 2000000) // 2)
    c.opt("expect_abort", 3)
    for v in range(n):
        c.load("tt", 1 + v, 59, cc, 500 + 100 * v, end)
    c.load_be(3, 1514, 1514, 10000, end)
    c.write()


def gen_ifg():
    """10 Gbit/s, 24 TT entries 70 ns apart, frames of 69 bytes (89 with preamble and IFG, so a
    lane-0 start needs the deficit idle count): the frames leave back to back, 100 cycles."""
    c = ResvCase("tx_ifg_dic", "Average IFG of back-to-back held frames at 10 Gbit/s")
    cc = 10000
    common_regs(c, ["10G", "10G"], ic_dur=cc)
    c.peer("es", 3, PEER)
    for i, cells in enumerate([96, 32, 56, 24, 24, 24]):
        c.reg(f"pool_limit{i}", cells)
    c.reg("lead", 1300)
    n = 24
    for v in range(n):
        c.vl(1 + v, 0x0100 + 1 + v, "tt", mask=3, mfs=69)
        for ch in range(2):
            c.disp(ch, 3000 + 70 * v, 1 + v, "reserve")
    cycles = 100
    end = cycles * cc
    c.opt("bp_tx", 0)
    c.opt("max_cycles", (end + 1000000) // 2)
    c.opt("ifg_check", (n - 1) * (cycles - 2))
    for v in range(n):
        c.load("tt", 1 + v, 64, cc, 100 + 40 * v, end)  # 64 + SN + FCS = 69 bytes
    c.write()


def gen_bag_commit():
    """1 Gbit/s, RC VL with BAG 1 ms: a frame at t = 0, a commit at 0.1 ms (the start of cycle 1)
    sets BAG 2 ms, the next frame arrives at 0.15 ms and may not leave before 2 ms."""
    rng = random.Random(65)
    c = ResvCase("tx_bag_commit", "BAG change at a commit: last release plus the new BAG")
    cc = 100000
    common_regs(c, ["1G", "1G"], ic_dur=cc)
    c.peer("es", 3, PEER)
    c.reg("commit_lead", 20000)
    c.vl(5, 0x0505, "rc", mask=3, prio=0, bag=1000000, jit=100000)
    c.lines.append("bank 1")
    c.vl(5, 0x0505, "rc", mask=3, prio=0, bag=2000000, jit=200000)
    c.lines.append("bank -")
    c.lines.append("commit 30000 1 1 ok")
    c.opt("bp_tx", 0)
    c.opt("drain", 2200000)
    c.opt("max_cycles", 5000000 // 2)
    for t in (0, 150000):
        c.host_frame("rc", 5, t, vl_host_frame(0x0505, 300, rng))
    for t in range(5000, 2100000, 50000):  # BE keeps the line in use
        c.host_frame("be", 3, t, be_frame(PEER, STATION, rng.randrange(60, 1514), rng))
    c.write()


def gen_lead():
    """Code 16 (units/sched.rst). tx_lead_100m: lead 130 us at 100 Mbit/s (above 16 bits, under
    the 400 us cycle), a TT frame admitted 100 us before its dispatch waits for the next cycle's,
    RESERVE entries under maximum-length BE, and a commit of the same tables is accepted.
    tx_lead_short: lead 125 ns, under every rate's minimum: a commit with entries on ch1 fails at
    10G, 1G and 100M, one with no entries (a VL change) is accepted."""
    c = ResvCase("tx_lead_100m", "lead above 65,535 ns at 100 Mbit/s")
    cc = 400000
    setup(c, "100M", cc, 130000)
    c.reg("commit_lead", 200000)
    offsets = [(150000, "reserve"), (300000, "reserve"), (320000, "shuffle"), (340000, "reserve")]

    def tables():
        for i, (off, mode) in enumerate(offsets):
            for ch in range(2):
                c.disp(ch, off + 40 * ch, 1 + i, mode)

    for i in range(len(offsets)):
        c.vl(1 + i, 0x0100 + 1 + i, "tt", mask=3, mfs=64)
    tables()
    c.lines.append("bank 1")
    tables()
    c.lines.append("bank -")
    c.lines.append(f"commit {2 * cc + 20000} 1 4 ok")
    cycles = 7
    end = cycles * cc
    c.opt("max_cycles", (end + 3000000) // 2)
    c.load("tt", 1, 59, cc, 5000, end)
    c.load("tt", 2, 59, cc, 200000, end)  # 100 us before its dispatch: inside lead
    c.load("tt", 3, 59, cc, 30000, end)
    c.load("tt", 4, 59, cc, 40000, end)
    c.load_be(3, 1514, 1514, 150000, end)
    c.opt("drain", 1500000)
    c.write()

    c = ResvCase("tx_lead_short", "Commit refused: lead under the pipeline minimum at every rate")
    cc = 100000
    setup(c, "10G", cc, LEAD_MIN["10G"] - 1)  # no dispatch entries run at this lead
    c.reg("commit_lead", 40000)
    c.vl(1, 0x0101, "tt", mask=3)
    for b, rate in enumerate(("10G", "1G", "100M"), start=1):
        c.lines.append(f"bank {b}")
        c.reg("rate1", rate)
        c.disp(1, 50000, 1)
        c.lines.append("bank -")
    c.lines.append("bank 4")  # no entries: code 16 does not apply
    c.vl(1, 0x0101, "tt", mask=3, mfs=100)
    c.lines.append("bank -")
    for k in range(3):
        c.lines.append(f"commit {10000 + k * cc} {1 + k} {2 + k} code16:1")
    c.lines.append(f"commit {10000 + 3 * cc} 4 5 ok")
    end = 7 * cc
    c.opt("max_cycles", (end + 2000000) // 2)
    c.load_be(3, 64, 1514, 20000, end)
    c.write()
    # one under the 100M and the 1G minimum, each accepted at the faster rate
    gen_lead_edge("tx_lead_edge", "1G", "100M", LEAD_MIN["100M"] - 1, 200000, "code16:1")
    gen_lead_edge("tx_lead_edge_1g", "10G", "1G", LEAD_MIN["1G"] - 1, 200000, "code16:1")
    # COMMIT_LEAD equal to LEAD + 64 ns
    gen_lead_edge("tx_lead_commit", "1G", "100M", 13000, 13064, "code16:0")
    gen_lead_cycle()


def gen_lead_cycle():
    """Code 16 for LEAD equal to the cycle length, IC_DUR 10 us << CC_LOG2 1: a commit with entries
    on both channels is refused; the initial tables have none, so nothing runs at that lead."""
    c = ResvCase("tx_lead_cycle", "Commit refused: lead equal to the cycle length")
    ic = 10000
    common_regs(c, ["1G", "1G"], cc_log2=1, ic_dur=ic)
    c.peer("es", 3, PEER)
    for i, cells in enumerate([64, 48, 72, 24, 24, 24]):
        c.reg(f"pool_limit{i}", cells)
    c.reg("lead", 2 * ic)
    c.reg("commit_lead", 40000)
    c.vl(1, 0x0101, "tt", mask=3)
    c.lines.append("bank 1")
    for ch in range(2):
        c.disp(ch, 5000 + 40 * ch, 1)
    c.lines.append("bank -")
    c.lines.append("commit 10000 1 4 code16:0")
    end = 10 * 2 * ic
    c.opt("max_cycles", (end + 2000000) // 2)
    c.load_be(3, 64, 1514, 20000, end)
    c.write()


def gen_free_by_check():
    """The commit check of the free-by words: an image whose RESERVE entry 2 on ch0 carries its
    offset + 8 ns is refused (code 13, ch0, entry 2); the same tables with the right words are
    accepted and run."""
    c = ResvCase("tx_free_by_check", "Commit refused: a RESERVE free-by word off by 8 ns")
    cc = 50000
    setup(c, "10G", cc, 1300)
    c.reg("commit_lead", 20000)
    entries = [(5000, "shuffle"), (5070, "shuffle"), (5140, "reserve"), (20000, "preempt"),
               (30000, "shuffle"), (30100, "reserve")]

    def tables():
        for i, (off, mode) in enumerate(entries):
            for ch in range(2):
                c.disp(ch, off + 40 * ch, 1 + i, mode)

    for i in range(len(entries)):
        c.vl(1 + i, 0x0100 + 1 + i, "tt", mask=3, mfs=64)
    tables()
    c.lines.append("bank 1")
    tables()
    c.lines.append("bank -")
    c.lines.append("commit 10000 1 2 nextbad0:2")
    c.lines.append(f"commit {cc + 10000} 1 3 ok")
    end = 5 * cc
    c.opt("max_cycles", (end + 2000000) // 2)
    c.opt("expect_abort", 3)
    for i in range(len(entries)):
        c.load("tt", 1 + i, 59, cc, 1000 + 100 * i, end)
    c.load_be(3, 1514, 1514, 1500, end)
    c.write()


def gen_free_by_edge(name, rate):
    """The free-by rule at its edge (units/sched.rst: H[k] <= max(off[k], H[k+1] - dmin), dmin
    the 92-byte time): a SHUFFLE entry 10 us before a RESERVE one, its VL's MFS 64, so the host's
    free-by word is exactly H[k+1] - dmin. The image with that word one ns later is refused with
    code 15; the exact one is accepted and runs."""
    c = ResvCase(name, f"Free-by words at the dmin edge at {rate}: 1 ns late refused, exact accepted")
    cc = 100000
    lead = {"10G": 1300, "1G": 13000}[rate]
    setup(c, rate, cc, lead)
    c.reg("commit_lead", 40000)
    entries = [(20000, "shuffle"), (30000, "reserve"), (60000, "shuffle"), (70000, "reserve")]

    def tables():
        for i, (off, mode) in enumerate(entries):
            for ch in range(2):
                c.disp(ch, off + 40 * ch, 1 + i, mode)

    for i in range(len(entries)):
        c.vl(1 + i, 0x0100 + 1 + i, "tt", mask=3, mfs=64)
    tables()
    c.lines.append("bank 1")
    tables()
    c.lines.append("bank -")
    c.lines.append("commit 10000 1 2 nextoff0:0:1")
    c.lines.append(f"commit {cc + 10000} 1 3 nextoff1:2:1")
    c.lines.append(f"commit {2 * cc + 10000} 1 4 ok")
    end = 5 * cc
    c.opt("max_cycles", (end + 1000000) // 2)
    for i in range(len(entries)):
        c.load("tt", 1 + i, 59, cc, 1000 + 100 * i, end)
    c.load_be(3, 64, 1514, 40000, end)
    c.write()


def gen_lead_edge(name, rate, short_rate, lead, commit_lead, verdict):
    """Commit of table set 1 (ch1 at short_rate) judged with verdict, then set 2 (ch1 at rate,
    where the lead is enough) judged: accepted if only the rate made set 1 fail."""
    c = ResvCase(name, f"Commit check of lead {lead} ns, COMMIT_LEAD {commit_lead} ns")
    cc = 200000
    setup(c, rate, cc, lead)
    c.reg("commit_lead", commit_lead)
    c.vl(1, 0x0101, "tt", mask=3, mfs=105)
    for ch in range(2):
        c.disp(ch, 100000 + 40 * ch, 1)
    for b, ch1_rate in ((1, short_rate), (2, rate)):
        c.lines.append(f"bank {b}")
        c.reg("rate0", rate)
        c.reg("rate1", ch1_rate)
        for ch in range(2):
            c.disp(ch, 100000 + 40 * ch, 1)
        c.lines.append("bank -")
    c.lines.append(f"commit 10000 1 2 {verdict}")
    c.lines.append(f"commit {cc + 10000} 2 3 {'ok' if verdict.endswith(':1') else verdict}")
    end = 4 * cc
    c.opt("max_cycles", (end + 2000000) // 2)
    c.load("tt", 1, 100, cc, 1000, end)
    c.load_be(3, 64, 1514, 30000, end)
    c.write()


def main():
    gen_hole()
    for seed, key in ((101, "10g"), (102, "1g"), (103, "100m")):
        gen_mix(key, seed)
    gen_late()
    gen_late_cut()
    gen_ifg()
    gen_bag_commit()
    gen_lead()
    gen_free_by_check()
    gen_free_by_edge("tx_free_by_edge_1g", "1G")
    gen_free_by_edge("tx_free_by_edge", "10G")
    return 0


if __name__ == "__main__":
    sys.exit(main())
