#!/usr/bin/env python3
"""Writes the cases of host frames stalled across a commit, commits across a loss of
synchronization, and block resets under TT and RC traffic, in dv/tests/cases with scapy."""
import random
import sys

from gen_cases import PEER, Case, common_regs, vl_host_frame

GEN = "dv/tests/gen/gen_stall_reset.py"
PEER_HEX = PEER.replace(":", "")
CC = 20000


def new_case(name, title):
    c = Case(name, title)
    c.lines[1] = f"# written by {GEN}; do not edit"
    return c


def host(c, cls, channel, t, frame, hold=None):
    """Host frame; hold=(beat, ns): the source stalls before that beat for that long."""
    h = f" hold={hold[0]}:{hold[1]}" if hold else ""
    c.host.append((t, f"host {cls} {channel} {t}{h} {frame.hex()}"))


# ---------------------------------------------------------------- stalled frames across commits
def stall_tables(c, k):
    """Bank k (0 initial, 1, 2). VL 5 moves ch0 -> ch1 -> ch0, VL 7 and VL 6 MFS 1518 -> 100,
    VL 8 RC ch0 MFS 128 -> ch1 MFS 1518, VL 10 TT -> RC (bank 2)."""
    ch5 = 1 if k == 1 else 0
    c.disp(0, 6000, 7)
    c.disp(1, 6000, 7)
    c.disp(ch5, 10000, 5)
    if k < 2:
        c.disp(0, 14000, 10)
        c.disp(1, 14000, 10)
    c.vl(5, 0x0C05, "tt", mask=1 << ch5, flags="tx")
    c.vl(7, 0x0C07, "tt", mask=3, flags="tx", mfs=1518 if k == 0 else 100)
    c.vl(6, 0x0C06, "rc", mask=3, flags="tx", bag=20000, mfs=1518 if k == 0 else 100)
    c.vl(8, 0x0C08, "rc", mask=1 if k == 0 else 2, flags="tx", bag=20000,
         mfs=128 if k == 0 else 1518)
    if k < 2:
        c.vl(10, 0x0C0A, "tt", mask=3, flags="tx")
    else:
        c.vl(10, 0x0C0A, "rc", mask=3, flags="tx", prio=1, bag=20000)


def gen_stall_commit():
    """TT and RC host frames stalled by the source mid-frame: across the shadow load and COMMIT
    only (decided while the commit is pending: the active bank judges), and across the swap
    (decided under the new bank). Commit 1 (cycle 6): VL 5 ch0 -> ch1, VL 7 and VL 6 MFS 100,
    VL 8 MFS 128 ch0 -> 1518 ch1; commit 2 (cycle 12): VL 5 back to ch0, VL 10 TT -> RC."""
    rng = random.Random(81)
    c = new_case("stall_commit", "Host frames stalled across a shadow load and a commit")
    common_regs(c, ["10G", "10G"], ic_dur=CC)
    c.reg("commit_lead", 18000)
    c.reg("transition", 6000)
    c.opt("bp_tx", 10)
    c.lines.append("# bank 0: the initial tables")
    stall_tables(c, 0)
    for k in (1, 2):
        c.lines.append(f"bank {k}")
        stall_tables(c, k)
    c.lines.append("bank -")
    c.lines.append(f"commit {4 * CC + 9000} 1 6 ok")   # swap at 120 us
    c.lines.append(f"commit {10 * CC + 9000} 2 12 ok")  # swap at 240 us
    f = lambda vl, n: vl_host_frame(0x0C00 + vl, n, rng)  # noqa: E731
    # before the commits: each VL once under bank 0; VL 8 at 300 bytes is over its MFS 128
    for cyc in (1, 2, 3):
        host(c, "tt", 7, cyc * CC + 1000, f(7, rng.randrange(64, 300)))
        host(c, "tt", 5, cyc * CC + 2000, f(5, rng.randrange(64, 300)))
        host(c, "tt", 10, cyc * CC + 3000, f(10, rng.randrange(64, 300)))
        host(c, "rc", 6, cyc * CC + 1500, f(6, rng.randrange(64, 300)))
    host(c, "rc", 8, 3 * CC + 4000, f(8, 300))
    # commit 1: shadow load and COMMIT at 89 us, swap at 120 us
    host(c, "tt", 7, 86000, f(7, 200), hold=(2, 6000))    # decided ~92 us: bank 0, MFS 1518
    host(c, "rc", 6, 86500, f(6, 300), hold=(3, 6000))    # decided ~93 us: bank 0, MFS 1518
    host(c, "tt", 5, 93000, f(5, 200), hold=(2, 30000))   # decided ~123 us: bank 1, ch1 only
    host(c, "rc", 6, 94000, f(6, 300), hold=(3, 29000))   # decided ~123 us: MFS 100, refused
    host(c, "rc", 8, 95000, f(8, 300))                    # behind it: bank 1, ch1, admitted
    host(c, "tt", 7, 130000, f(7, 80))                    # bank 1: 85 bytes on the wire fit
    host(c, "tt", 7, 131000, f(7, 200))                   # bank 1: over MFS 100, refused
    for cyc in (7, 8, 9):
        host(c, "tt", 5, cyc * CC + 2000, f(5, rng.randrange(64, 300)))
        host(c, "tt", 10, cyc * CC + 3000, f(10, rng.randrange(64, 300)))
        host(c, "rc", 8, cyc * CC + 1500, f(8, rng.randrange(64, 600)))
    # commit 2: shadow load and COMMIT at 209 us, swap at 240 us
    host(c, "tt", 5, 205000, f(5, 150), hold=(2, 37000))  # decided ~242 us: bank 2, ch0 only
    host(c, "rc", 10, 206000, f(10, 120), hold=(2, 37000))  # decided ~243 us: bank 2, RC
    host(c, "tt", 10, 243500, f(10, 100))                 # bank 2: VL 10 is RC, refused
    host(c, "rc", 6, 250000, f(6, 80))
    for cyc in (13, 14, 15):
        host(c, "tt", 5, cyc * CC + 2000, f(5, rng.randrange(64, 300)))
        host(c, "rc", 10, cyc * CC + 3000, f(10, rng.randrange(64, 300)))
        host(c, "tt", 7, cyc * CC + 4000, f(7, 80))
    end = 16 * CC
    c.load_be(3, PEER_HEX, 64, 1514, 3000, end)
    c.opt("run", 2 * CC)
    c.opt("max_cycles", (end + 400000) // 2)
    c.write()


# ---------------------------------------------------------------- commits across a loss of sync
IC = CC
GAP, RESUME = 14, 20  # peer SMs silent for cycles 14..19 after the first host cycle


def sync_regs(c):
    c.reg("role", 2)
    c.reg("max_tx_delay", 10000)
    c.reg("precision", 40)
    c.reg("sm_dispatch", 1000)
    c.reg("expected_pit", 11000)
    c.reg("rx_delay_sfd", 1)
    for ch in range(2):
        c.reg(f"wire_delay{ch}", 50)
    c.lines.append("switch 0 800 50")
    c.lines.append("switch 1 1100 50")
    c.lines.append("peer sm 3 020000000021 00000001 5 1000")
    c.lines.append("peer sm 3 020000000022 00000002 4 1010")
    c.peer("es", 3, PEER)


# (VL, ch0 offset, ch1 offset, host write phase in the cycle before), as in sync_loss_launch
SYNC_TT = [(1, 1000, 1100, 15000), (2, 5000, 5040, 500), (3, 13000, 13040, 8000)]


def sync_tables(c, k):
    """Bank 0 and 1: VL 2 and 3 change offset (5000 <-> 9000, 13000 <-> 16000), VL 3 moves to ch0
    only in bank 1; VL 10 RC BAG 10 us throughout."""
    for vl, off0, off1, _ in SYNC_TT:
        mask = 3
        if k == 1 and vl == 2:
            off0, off1 = off0 + 4000, off1 + 4000
        if k == 1 and vl == 3:
            off0, off1, mask = off0 + 3000, None, 1
        c.disp(0, off0, vl)
        if off1 is not None:
            c.disp(1, off1, vl)
        c.vl(vl, 0x0E00 + vl, "tt", mask=mask)
    c.vl(10, 0x0E0A, "rc", mask=3, bag=10000, jit=1000)


def sync_commit_case(name, title, commits, cycles, opts=()):
    c = new_case(name, title)
    common_regs(c, ["10G", "10G"], ic_dur=IC)
    sync_regs(c)
    c.reg("commit_lead", 30000)
    c.reg("transition", 6000)
    c.lines.append("# bank 0: the initial tables")
    sync_tables(c, 0)
    c.lines.append("bank 1")
    sync_tables(c, 1)
    c.lines.append("bank -")
    c.lines += commits
    for name_value in opts:
        c.opt(*name_value)
    c.opt("bp_tx", 10)
    c.opt("host_sync", 4)
    c.opt("sync_after", 10)
    c.opt("sync_tt", 1)
    c.opt("sync_gap", GAP)
    c.opt("sync_resume", RESUME)
    end = cycles * IC
    for vl, _, _, phase in SYNC_TT:
        # up to the cycle whose end loses sync, then none until the INs are back
        c.load("tt", vl, 60 + 8 * vl, IC, phase, (GAP + 2) * IC)
        c.load("tt", vl, 60 + 8 * vl, IC, RESUME * IC + phase, end)
    c.load("rc", 10, 200, 10000, 3000, end)
    c.load_be(3, PEER_HEX, 64, 400, 6000, end)
    c.opt("run", 2 * IC)
    c.opt("max_cycles", (end + 600000) // 2)
    c.write()


def gen_sync_commits():
    # sync is lost at the end of cycle 15 (STABLE rides over one silent cycle) and back with
    # the first IN of cycle 20
    sync_commit_case(
        "commit_sync_lost", "SC: commit whose point of no return falls in a loss of sync",
        [f"commit {11 * IC + 9000} 1 17 synclost {18 * IC}",  # code 14, nothing switches
         f"commit {24 * IC} 1 26 ok",                          # after the return: switches
         f"commit {30 * IC} 0 32 ok"], 36)
    sync_commit_case(
        "commit_sync_return", "SC: commit armed as sync is lost, point of no return after it "
        "returns",
        [f"commit {15 * IC + 1000} 1 24 ok",  # armed in the last synchronized cycle, re-checked
         f"commit {28 * IC} 0 30 ok"], 34)
    sync_commit_case(
        "commit_sync_frozen", "SC: sync lost after the point of no return: swap without sync",
        [f"commit {12 * IC + 9000} 1 16 ok",  # frozen at 16 x IC - 2.1 us, sync lost at 16 x IC
         f"commit {26 * IC} 0 28 ok"], 32)


def gen_sync_frozen_mid():
    """SC with a communication cycle of two integration cycles and LEAD 25 us: the commit is
    frozen 25.1 us before its target and sync is lost 5 us later, at the integration cycle in
    the middle of the cycle before the target; the INs come back four cycles after the target.
    The commit must still land on its target (point of no return, ``units/host.rst``)."""
    cc = 2 * IC
    c = new_case("commit_sync_frozen_mid", "SC: sync lost mid-cycle after the point of no return")
    common_regs(c, ["10G", "10G"], cc_log2=1, ic_dur=IC)
    sync_regs(c)
    c.reg("lead", 25000)
    c.reg("commit_lead", 40000)
    c.reg("transition", 6000)
    # (VL, bank 0 offset, bank 1 offset, host write phase): offsets past LEAD, so each entry is
    # staged in its own cycle, after the write
    tt = [(1, 30000, 30000, 1000), (2, 33000, 35000, 1500), (3, 37000, 39000, 2000)]
    for k in (0, 1):
        if k:
            c.lines.append("bank 1")
        else:
            c.lines.append("# bank 0: the initial tables")
        for vl, off0, off1, _ in tt:
            off = off1 if k else off0
            c.disp(0, off, vl)
            if not (k and vl == 3):
                c.disp(1, off + 40, vl)
            c.vl(vl, 0x0F00 + vl, "tt", mask=1 if (k and vl == 3) else 3)
        c.vl(10, 0x0F0A, "rc", mask=3, bag=10000, jit=1000)
    c.lines.append("bank -")
    # target cycle 10 starts at 400 us (integration cycle 20): frozen at 374.9 us, sync lost at
    # the start of integration cycle 19 (380 us); INs back in integration cycle 25, off a cycle
    # boundary, so TT dispatch resumes with cycle 13
    c.lines.append(f"commit {8 * cc + 5000} 1 10 ok")
    c.lines.append(f"commit {16 * cc} 0 18 ok")
    c.opt("swap_nosync", 1)
    c.opt("bp_tx", 10)
    c.opt("host_sync", 4)
    c.opt("sync_after", 10)
    c.opt("sync_tt", 1)
    c.opt("sync_gap", 17)
    c.opt("sync_resume", 25)
    end = 22 * cc
    for vl, _, _, phase in tt:
        # the last frames before the loss are staged before it and due in it (held across it)
        c.load("tt", vl, 60 + 8 * vl, cc, phase, 9 * cc + 3000)
        c.load("tt", vl, 60 + 8 * vl, cc, 14 * cc + phase, end)
    c.load("rc", 10, 200, 10000, 3000, end)
    c.load_be(3, PEER_HEX, 64, 400, 6000, end)
    c.opt("run", 2 * cc)
    c.opt("max_cycles", (end + 600000) // 2)
    c.write()


# ---------------------------------------------------------------- resets under traffic
def reset_tables(c, k):
    """Bank 0 and 1: TT VLs 1-4 on both channels (VL 2 moves 2 us in bank 1), RC VLs 10 and 11
    (VL 11 ch0 only, both channels in bank 1)."""
    offs = {1: 1000, 2: 6000, 3: 10000, 4: 15000}
    for vl, off in offs.items():
        if k == 1 and vl == 2:
            off += 2000
        c.disp(0, off, vl)
        c.disp(1, off + 40, vl)
    for vl in offs:
        c.vl(vl, 0x0D00 + vl, "tt", mask=3, flags="tx")
    c.vl(10, 0x0D0A, "rc", mask=3, flags="tx", prio=0, bag=8000, jit=800)
    c.vl(11, 0x0D0B, "rc", mask=1 if k == 0 else 3, flags="tx", prio=2, bag=12000, jit=1200)


def traffic(c, t_from, t_to):
    for vl, phase in ((1, 15000), (2, 2000), (3, 5000), (4, 9000)):
        c.load("tt", vl, 60 + 40 * vl, CC, t_from + phase, t_to)
    c.load("rc", 10, 300, 8000, t_from + 700, t_to)
    c.load("rc", 11, 900, 12000, t_from + 4100, t_to)
    c.load_be(3, PEER_HEX, 64, 1514, 4000, t_to)


def reset_case(name, title, reset_at, commits, cycles):
    """Traffic from cycle 0; a reset at reset_at; afterwards the same traffic from the new first
    cycle and commits counted from it (records after the reset are written at reset_at + t)."""
    c = new_case(name, title)
    common_regs(c, ["10G", "10G"], ic_dur=CC)
    c.reg("commit_lead", 18000)
    c.reg("transition", 6000)
    c.lines.append("# bank 0: the initial tables")
    reset_tables(c, 0)
    c.lines.append("bank 1")
    reset_tables(c, 1)
    c.lines.append("bank -")
    c.lines += commits
    c.opt("reset_at", reset_at)
    c.opt("bp_tx", 10)
    c.opt("bp_rx", 10)
    traffic(c, 0, reset_at)
    traffic(c, reset_at, reset_at + cycles * CC)
    c.opt("run", 2 * CC)
    c.opt("max_cycles", (reset_at + cycles * CC + 600000) // 2)
    c.write()


def gen_resets():
    # commit cycles after a reset count whole cycles from the reset point (a)
    r = 5 * CC + 10060  # VL 3 dispatched at 10 us (ch0) and 10.04 us (ch1): both on the line
    a = r - r % CC
    reset_case("reset_tt_rc", "Block reset in the middle of TT and RC traffic", r,
               [f"commit {r + 4 * CC + 9000} 1 {a // CC + 6} ok",
                f"commit {r + 8 * CC + 9000} 0 {a // CC + 10} ok"], 12)
    r = 5 * CC + 6500  # commit armed for cycle 7, reset 30 us before its swap
    a = r - r % CC
    reset_case("reset_armed", "Block reset while a commit is armed", r,
               [f"commit {4 * CC + 9000} 1 7 ok",
                f"commit {r + 3 * CC + 9000} 1 {a // CC + 5} ok",
                f"commit {r + 7 * CC + 9000} 0 {a // CC + 9} ok"], 11)
    r = 6 * CC + 2500  # swap at 120 us, TRANSITION until 126 us
    a = r - r % CC
    reset_case("reset_transition", "Block reset during a commit's TRANSITION", r,
               [f"commit {4 * CC + 9000} 1 6 ok",
                f"commit {r + 3 * CC + 9000} 1 {a // CC + 5} ok",
                f"commit {r + 7 * CC + 9000} 0 {a // CC + 9} ok"], 11)


def gen_reset_integrate():
    """SC: the block is reset while integrating (peer SMs' INs arriving, no origin yet), then
    integrates again; RC and BE run throughout, synchronized time measured after 30 cycles."""
    c = new_case("reset_integrate", "SC: block reset during integration, then integration again")
    common_regs(c, ["10G", "10G"], ic_dur=IC)
    sync_regs(c)
    c.lines.append("# no TT: stimulus starts at the enable, before any cycle origin")
    c.vl(10, 0x0E0A, "rc", mask=3, bag=10000, jit=1000)
    c.opt("reset_at", 21000)
    c.opt("bp_tx", 10)
    end = 21000 + 60 * IC
    c.load("rc", 10, 200, 10000, 3000, end)
    c.load_be(3, PEER_HEX, 64, 400, 6000, end)
    c.opt("sync_after", 30)
    c.opt("run", 2 * IC)
    c.opt("max_cycles", (end + 600000) // 2)
    c.write()


def main():
    gen_stall_commit()
    gen_sync_commits()
    gen_sync_frozen_mid()
    gen_resets()
    gen_reset_integrate()
    return 0


if __name__ == "__main__":
    sys.exit(main())
