#!/usr/bin/env python3
"""Writes the receive, PCF-order and commit cases in dv/tests/cases with scapy (FCS from
zlib.crc32); helpers and record format as gen_cases.py (dv/tests/gen/README.rst)."""
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from gen_cases import (ECHO, PCF_VL_ID, PEER, STATION, Case, Ether, Raw, be_frame,  # noqa: E402
                       common_regs, fcs, pcf_frame, vl_host_frame, vl_mac, vl_wire_frame)

GEN = "dv/tests/gen/gen_rx_sync.py"


def new_case(name, title):
    c = Case(name, title)
    c.lines[1] = f"# written by {GEN}; do not edit"
    return c


def next_sn(sn):
    return 1 if sn >= 255 else sn + 1


def gen_rx_babble():
    """A babbling sender: RC past its BAG on ch0 and TT outside its windows and several per
    window on both channels; the well-behaved VLs beside it must be delivered untouched."""
    rng = random.Random(21)
    c = new_case("rx_babble", "Receive: babbling TT and RC sender beside well-behaved VLs")
    common_regs(c, ["10G", "10G"])
    cc = 20000
    c.vl(1, 0x0101, "tt", flags="tx,rx", skew=4000)               # babbling TT
    c.vl(2, 0x0202, "rc", flags="tx,rx", bag=10000, jit=500, skew=4000)  # babbling RC
    c.vl(3, 0x0303, "rc", flags="tx,rx,int", bag=5000, jit=500, mcfl=1, skew=4000)
    c.vl(4, 0x0404, "tt", flags="tx,rx,int", mcfl=1, skew=4000)
    for ch in range(2):
        c.acc(ch, 2000, 3500, 1)
        c.acc(ch, 9000, 10000, 4)
    c.opt("bp_rx", 30)
    sn = {1: 0, 2: 0, 3: 0, 4: 0}
    cycles = 12
    for k in range(cycles):
        base = k * cc
        # TT VL 1: three frames inside the window (one accepted [R6]) and one outside, ch1
        # copies 150 ns after ch0's
        for dt in (2100, 2600, 3100, 6000 + 100 * (k % 5)):
            f = vl_wire_frame(0x0101, sn[1], rng.randrange(60, 160), rng)
            c.net_frame(0, base + dt, f)
            c.net_frame(1, base + dt + 150, f)
            sn[1] = next_sn(sn[1])
        # TT VL 4, well behaved: one frame per window on both channels
        f = vl_wire_frame(0x0404, sn[4], 120, rng)
        c.net_frame(0, base + 9200, f)
        c.net_frame(1, base + 9400, f)
        sn[4] = next_sn(sn[4])
    # RC VL 2 babbles on ch0 at 4x its BAG; ch1 carries it at its BAG
    for i in range(4 * cycles * cc // 10000):
        t = 1000 + i * 2500
        f = vl_wire_frame(0x0202, sn[2], 200, rng)
        sn[2] = next_sn(sn[2])
        c.net_frame(0, t, f)
        if i % 4 == 0:
            c.net_frame(1, t + 300, f)
    # RC VL 3, well behaved on both channels at its BAG
    for i in range(cycles * cc // 5000):
        f = vl_wire_frame(0x0303, sn[3], 300, rng)
        sn[3] = next_sn(sn[3])
        c.net_frame(0, 1500 + i * 5000, f)
        c.net_frame(1, 1500 + i * 5000 + 400, f)
    c.write()


def gen_rx_sn():
    """SN integrity across the wrap: losses on one channel within MCFL, a loss beyond MCFL on
    ch1 (one integrity_err on ch1, which then resynchronizes: its SN 20 is delivered when ch0's
    copy has a bad FCS), then a sender restart with SN 0 that both channels take."""
    rng = random.Random(22)
    c = new_case("rx_sn", "Receive: SN wrap with one-channel loss, loss past MCFL, restart")
    common_regs(c, ["10G", "10G"])
    bag = 4000
    c.vl(1, 0x0A01, "rc", flags="tx,rx,int", bag=bag, jit=400, mcfl=2, skew=3000)
    c.vl(2, 0x0A02, "tt", flags="tx,rx,int", mcfl=1, skew=3000)
    for ch in range(2):
        c.acc(ch, 5000, 6000, 2)
    c.opt("bp_rx", 30)
    # RC VL 1: fresh state takes the first SN (240), then up past the wrap
    seq = list(range(240, 256)) + list(range(1, 30))
    lost_ch1 = {255, 2, 3}                 # within MCFL: dist 2 and 3 <= 1 + MCFL
    lost_ch0 = {250, 7}
    past_mcfl = set(range(12, 16))         # ch1 misses 4 in a row: 16 is dist 5 > 3
    bad_fcs_ch0 = 20                       # only ch1, resynchronized at 16, can deliver it
    t = 1000
    for s in seq:
        f = vl_wire_frame(0x0A01, s, rng.randrange(80, 300), rng)
        if s == bad_fcs_ch0:
            bad = bytearray(f)
            bad[-3] ^= 0x08
            c.net_frame(0, t, bytes(bad))
        elif s not in lost_ch0:
            c.net_frame(0, t, f)
        if s not in lost_ch1 and s not in past_mcfl:
            c.net_frame(1, t + 500, f)
        t += bag
    # sender restart: SN 0 on both channels, then 1, 2, ... again; ch1 recovers on the 0
    t += 3 * bag
    s = 0
    for i in range(12):
        f = vl_wire_frame(0x0A01, s, 100, rng)
        c.net_frame(0, t, f)
        c.net_frame(1, t + 500, f)
        s = next_sn(s)
        t += bag
    # TT VL 2 across the wrap, one frame per 20 us cycle, SN 255 lost on ch0 only
    s = 250
    for k in range(10):
        f = vl_wire_frame(0x0A02, s, 90, rng)
        if s != 255:
            c.net_frame(0, k * 20000 + 5200, f)
        c.net_frame(1, k * 20000 + 5400, f)
        s = next_sn(s)
    c.write()


def gen_rx_err():
    """Every receive drop reason to its counter at 1G (GMII) and 100M (MII), with the RX TT pool
    below one maximum frame so TT frames are refused whole (no_buffer) [R7], and MFS at its
    boundary [R11]."""
    rng = random.Random(23)
    c = new_case("rx_err", "Receive: drop reasons and counters at 1G and 100M, RX TT pool short")
    common_regs(c, ["1G", "100M"], ic_dur=200000)
    # RX TT pool of 8 cells cannot hold the 24-cell reservation of a maximum frame
    for i, cells in enumerate([24, 24, 24, 8, 48, 48]):
        c.reg(f"pool_limit{i}", cells)
    c.vl(1, 0x0B01, "tt", flags="tx,rx")
    c.vl(2, 0x0B02, "rc", flags="tx,rx", bag=20000, jit=2000, mfs=100)
    c.vl(3, 0x0B03, "rc", flags="tx", bag=20000, jit=2000)        # receive disabled
    for ch in range(2):
        c.acc(ch, 10000, 60000, 1)
    c.opt("bp_rx", 20)
    byte_ns = {0: 8, 1: 80}
    for ch in range(2):
        sn = 0
        # TT into its window: refused for lack of RX buffer
        c.net_frame(ch, 10500 + 2000 * ch, vl_wire_frame(0x0B01, 0, 100, rng))
        t = 70000 + 1000 * ch
        frames = []
        # MFS 100 counts destination through FCS: 100 passes, 101 is dropped
        for length in (95, 96, 97):               # wire lengths 100, 101, 102 with SN and FCS
            frames.append((vl_wire_frame(0x0B02, sn, length, rng), "-"))
            sn = next_sn(sn)
        frames.append((vl_wire_frame(0x0B03, 0, 80, rng), "-"))       # VL with rx disabled
        frames.append((vl_wire_frame(0x0B05, 0, 80, rng), "-"))       # VL not configured
        frames.append((fcs(be_frame(STATION, PEER, 59, rng)), "-"))   # 63 bytes: runt
        frames.append((fcs(be_frame(STATION, PEER, 60, rng)), "-"))   # 64 bytes: good
        frames.append((fcs(be_frame(STATION, PEER, 1515, rng)), "-"))  # 1519: oversize
        frames.append((fcs(be_frame(STATION, PEER, 1514, rng)), "-"))  # 1518: good
        frames.append((fcs(be_frame(STATION, PEER, 300, rng)), "err=100"))  # PHY error
        bad = bytearray(fcs(be_frame(STATION, PEER, 200, rng)))
        bad[-2] ^= 0x01
        frames.append((bytes(bad), "-"))                               # FCS error
        frames.append((fcs(be_frame("02:00:00:00:00:77", PEER, 100, rng)), "-"))  # addr_drop
        frames.append((fcs(be_frame("ff:ff:ff:ff:ff:ff", PEER, 100, rng)), "-"))  # broadcast
        for f, opt in frames:
            c.net_frame(ch, t, f, opt)
            t += (len(f) + 20) * byte_ns[ch] + 3000  # frame time, gap and margin
    c.write()


def gen_pcf_order():
    """Two peer SMs, one per channel, through switches of 800 and 1,100 ns: the later-sent IN
    arrives first, the permanence log must show send order [S5, S8]. PCFs with a wrong domain,
    a bad type or tc past MAX_TX_DELAY are refused (pcf_drop), and host frames with Ethertype
    0x891D or the PCF destination are refused at the writer [S10]."""
    rng = random.Random(24)
    c = new_case("pcf_order", "PCFs in inverted order through two switches; PCF refusals")
    common_regs(c, ["10G", "10G"])
    c.reg("role", 2)
    c.reg("max_tx_delay", 10000)
    c.reg("precision", 40)
    c.reg("sm_dispatch", 1000)
    c.reg("expected_pit", 1000 + 10000)
    c.reg("rx_delay_sfd", 1)
    c.vl(1, 0x0C01, "rc", mask=3, bag=10000, jit=1000)
    for ch in range(2):
        c.reg(f"wire_delay{ch}", 50)
    c.lines.append("switch 0 800 50")
    c.lines.append("switch 1 1100 50")
    # SM 21 sends 10 ns before SM 22 but over the slower switch: its IN arrives ~290 ns later
    c.lines.append("peer sm 2 020000000021 00000001 5 1000")
    c.lines.append("peer sm 1 020000000022 00000002 4 1010")
    c.opt("run", 40 * 20000)
    c.opt("sync_after", 20)
    c.opt("perm_log", 16)
    # refused PCFs, at odd times between the INs (local time from enable)
    t = 7300
    bad = [pcf_frame(1, 1, 5, 7, 1, 500),                  # another domain
           pcf_frame(1, 1, 5, 1, 0, 500),                  # type 0
           pcf_frame(1, 1, 5, 1, 4, 500),                  # type 4
           pcf_frame(1, 1, 5, 1, 0x11, 500),               # type with [7:4] set
           pcf_frame(1, 1, 5, 1, 1, 10001)]                # tc past MAX_TX_DELAY
    for k in range(12):
        c.net_frame(k % 2, t, bad[k % len(bad)])
        t += 40000 + 130 * k
    # host frames: PCF Ethertype (BE and RC), PCF destination, and good ones beside them
    pcf_dst = vl_mac(PCF_VL_ID)
    for k in range(4):
        base = 50000 + k * 60000
        body = bytes(rng.randrange(256) for _ in range(80))
        c.host_frame("be", 3, base, bytes(Ether(dst=ECHO, src=STATION, type=0x891D) / Raw(body)))
        c.host_frame("be", 3, base + 2000, bytes(Ether(dst=pcf_dst, src=STATION, type=0x88B5)
                                                  / Raw(body)))
        c.host_frame("rc", 1, base + 4000, bytes(Ether(dst=vl_mac(0x0C01), src=STATION,
                                                       type=0x891D) / Raw(body)))
        c.host_frame("be", 3, base + 6000, be_frame(ECHO, STATION, 200, rng))
        c.host_frame("rc", 1, base + 20000, vl_host_frame(0x0C01, 120, rng))
    c.write()


# commit test: three table sets; bank 1 moves ch1 to 1 Gbit/s and puts a TT dispatch at offset 0
CMT_CC = 20000
CMT_BANKS = {
    # rates, dispatch offsets (VL 1, VL 2) per channel, VL 8 receive windows, VL 20 BAG
    0: (("10G", "10G"), ((5000, 12000), (5040, 12040)), ((2000, 3500), (17000, 21000)), 4000),
    1: (("10G", "1G"), ((0, 9000), (0, 9040)), ((6000, 8000),), 6000),
    2: (("10G", "10G"), ((3000, 15000), (3040, 15040)), ((12000, 13000),), 5000),
}
# where VL 8's frame sits in a cycle of each bank
CMT_RX_AT = {0: (2500, 18000), 1: (7000,), 2: (12500,)}


def cmt_tables(c, bank, reuse_vl):
    rates, disp, acc, bag = CMT_BANKS[bank]
    for ch, r in enumerate(rates):
        c.reg(f"rate{ch}", r)
    for ch in range(2):
        mode = "shuffle" if bank == 2 else "reserve"
        c.disp(ch, disp[ch][0], 1, mode)
        c.disp(ch, disp[ch][1], 2, mode)
        for o, cl in acc:
            c.acc(ch, o, cl, 8)
    c.vl(1, 0x0D01, "tt", mask=3)
    c.vl(2, 0x0D02, "tt", mask=3)
    c.vl(8, 0x0D08, "tt", flags="tx,rx", skew=3000)
    c.vl(9, 0x0D09, "rc", flags="tx,rx", bag=2000 + 500 * bank, jit=300, skew=3000)
    # index 10 re-used: bank 2 gives it another VL ID, whose receive state starts fresh [R2]
    if reuse_vl:
            c.vl(10, 0x0E0A if bank == 2 else 0x0D0A, "rc", flags="tx,rx,int", bag=2000, jit=300,
             mcfl=1, skew=3000)
    c.vl(20, 0x0D14, "rc", mask=3, bag=bag, jit=bag // 10)
    c.vl(21, 0x0D15, "rc", mask=1, prio=1, bag=8000, jit=800)


def gen_commit(name, first, commits, fail_at, reuse_vl=True):
    """Cycle-targeted commits under TT, RC and BE traffic, one every two cycles from cycle
    first: dispatch tables, VL entries, acceptance windows and ch1's rate (10G/1G) change; one
    bank dispatches at offset 0, on the cycle of its switch and rate change. Commits in fail_at
    are late or carry a bad CRC and switch nothing. Frames sent just before a boundary into an
    old-bank window that runs past it are accepted [S1]."""
    rng = random.Random(25 + first)
    c = new_case(name, f"{commits} bank commits under traffic from cycle {first}: schedules, "
                 "VLs, windows, rates")
    common_regs(c, ["10G", "10G"], ic_dur=CMT_CC)
    c.reg("commit_lead", 18000)
    c.reg("transition", 6000)
    for i, cells in enumerate([48, 48, 56, 24, 24, 48]):
        c.reg(f"pool_limit{i}", cells)
    c.opt("bp_tx", 10)
    c.opt("bp_rx", 20)
    c.opt("rc_jitter", 500000)
    c.lines.append("# bank 0: the initial tables")
    cmt_tables(c, 0, reuse_vl)
    for b in (1, 2):
        c.lines.append(f"bank {b}")
        cmt_tables(c, b, reuse_vl)
    c.lines.append("bank -")
    # commit k: written at offset 9000 of cycle first + 2k, for cycle first + 2k + 2 (31 us
    # ahead); a late one names the next cycle (11 us ahead)
    active = {}                      # cycle -> bank
    order = [1, 2, 0]
    n_ok = 0
    for k in range(commits):
        cyc = first + 2 * k
        issue = cyc * CMT_CC + 9000
        kind = fail_at.get(k, "ok")
        if kind == "late":
            c.lines.append(f"commit {issue} {order[n_ok % 3]} {cyc + 1} late")
            continue
        if kind == "crc":
            c.lines.append(f"commit {issue} {order[n_ok % 3]} {cyc + 2} crc")
            continue
        nxt = order[n_ok % 3]
        n_ok += 1
        c.lines.append(f"commit {issue} {nxt} {cyc + 2} ok")
        active[cyc + 2] = nxt
    cycles = first + 2 * commits + 4
    b = 0
    for x in range(cycles):
        b = active.get(x, b)
        active[x] = b
    end = cycles * CMT_CC
    c.opt("max_cycles", (end + 1000000) // 2)
    # host load: TT VLs once per cycle, RC at periods at or above every bank's BAG, BE on ch0
    c.load("tt", 1, 100, CMT_CC, 100, end)
    c.load("tt", 2, 300, CMT_CC, 600, end)
    c.load("rc", 20, 200, 8000, 300, end)
    c.load("rc", 21, 400, 10000, 700, end)
    c.lines.append(f"load be 1 {ECHO.replace(':', '')} 64 1514 1500 {end}")
    c.lines.append(f"load be 2 {ECHO.replace(':', '')} 64 300 20000 {end}")
    # network: VL 8 into each cycle's windows on both channels, VL 9 RC on ch0
    sn8 = 0
    sn9 = 0
    sn10 = {0x0D0A: 10, 0x0E0A: 200}
    for x in range(1, cycles - 1):
        base = x * CMT_CC
        b = active[x]
        late_copy = b == 0 and active[x + 1] != 0   # last cycle before a switch away from bank 0
        for at in CMT_RX_AT[b]:
            f = vl_wire_frame(0x0D08, sn8, rng.randrange(60, 120), rng)
            sn8 = next_sn(sn8)
            if late_copy and at == 18000:
                # sent just before the boundary, arrives 600 ns after it: the old window is open
                c.net_frame(0, base + CMT_CC + 600, f)
            else:
                c.net_frame(0, base + at, f)
            c.net_frame(1, base + at + 300, f)
        for at in (4000, 9500, 14500):
            f = vl_wire_frame(0x0D09, sn9, 150, rng)
            sn9 = next_sn(sn9)
            c.net_frame(0, base + at, f)
        if not reuse_vl:
            continue
        # index 10 mid-cycle, clear of TRANSITION; the two IDs' SNs are far apart, so only a
        # fresh state takes the first frame after the ID changes
        vl_id = 0x0E0A if b == 2 else 0x0D0A
        f = vl_wire_frame(vl_id, sn10[vl_id], 100, rng)
        sn10[vl_id] = next_sn(sn10[vl_id])
        c.net_frame(0, base + 10500, f)
        c.net_frame(1, base + 10800, f)
    c.write()


def main():
    gen_rx_babble()
    gen_rx_sn()
    gen_rx_err()
    gen_pcf_order()
    # the first commit 240 us after enable: past the reset value of COMMIT_LEAD (200 us)
    gen_commit("commit", 12, 56, {17: "late", 29: "crc", 41: "late"})
    # the same without the re-used index: another draw of frame lengths and times
    gen_commit("commit_b", 12, 56, {17: "late", 29: "crc", 41: "late"}, reuse_vl=False)
    # commits right after enable, with COMMIT_LEAD just lowered from its reset value
    gen_commit("commit_early", 1, 6, {})
    return 0


if __name__ == "__main__":
    sys.exit(main())
