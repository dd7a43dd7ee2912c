#!/usr/bin/env python3
"""Writes the commit target cases under full load (commit_load, commit_load_flight) in
dv/tests/cases with scapy; helpers and record format as gen_cases.py (dv/tests/gen/README.rst)."""
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from gen_cases import ECHO, Case, common_regs, vl_host_frame  # noqa: E402

GEN = "dv/tests/gen/gen_commit_load.py"
CC = 20000                 # communication cycle = one integration cycle, ns
LEAD = 2000                # staging lead (reset value)
COMMIT_LEAD = 18000
TRANSITION = 6000
NBANK = 15                 # table sets 1..15, used in turn by the good commits
# ch1's rate in banks 1..15 (bank 0: 10G): every ordered pair of rates follows in the first six;
# 100M is rare, since a commit leaving it is armed eight cycles ahead
RATE_SEQ = ["1G", "100M", "10G", "100M", "1G", "10G", "1G", "10G", "10G", "1G", "10G", "1G",
            "10G", "1G", "10G"]
TT_VLS = [1, 2, 3, 4, 5]
RC_VLS = [(10, 0), (11, 0), (12, 1), (13, 1), (14, 2), (15, 2), (16, 3), (17, 3)]  # (index, level)
ADMIT_BEFORE = 1500        # a TT write keeps this far before a staging of its VL (queueing)
ADMIT_AFTER = 500          # and this far after one
SWAP_QUIET = 2500          # no TT write this soon after a cycle start (post-swap settle pass)


def new_case(name, title):
    c = Case(name, title)
    c.lines[1] = f"# written by {GEN}; do not edit"
    return c


def pick_offsets(rng, n, rate, at_start=False):
    """n dispatch offsets on one channel: near the boundary, near LEAD, else anywhere; at 1G all
    of them within 3 us of the boundary, so a maximum BE frame fits between the clusters.
    at_start: the first one within 200 ns of the boundary."""
    for _ in range(1000):
        offs = [rng.randrange(0, 200)] if at_start else []
        for _ in range(n - len(offs)):
            kind = rng.choice(["start", "lead", "end", "any"] if rate == "10G" else
                              ["start", "lead", "end"])
            if kind == "start":
                o = rng.randrange(0, 400)
            elif kind == "lead":
                o = LEAD + rng.randrange(-300, 300)
            elif kind == "end":
                o = CC - rng.randrange(300, 4000)
            else:
                o = rng.randrange(3000, CC - 3000)
            offs.append(o)
        offs.sort()
        gap = 1500 if rate == "10G" else 1900
        ring = offs + [offs[0] + CC]
        if all(b - a >= gap for a, b in zip(ring, ring[1:])):
            return offs
    raise RuntimeError(f"no dispatch table of {n} entries fits at {rate}")


def make_bank(rng, idx, num_ch, prev_rates):
    """One table set: rates, TT VL classes and masks, dispatch tables, RC BAGs."""
    rates = ["10G"] * num_ch
    rates[1] = RATE_SEQ[idx - 1]
    rates[0] = rng.choice(["10G", "10G", "1G"])
    if num_ch == 3:
        rates[2] = RATE_SEQ[(idx + 6) % NBANK]
    tt_ch = [ch for ch in range(num_ch) if rates[ch] != "100M"]  # no TT at 100M
    vls = {}
    per_ch = {ch: [] for ch in range(num_ch)}
    for v in TT_VLS:
        if rng.random() < 0.2:
            # TT -> RC: not on a 100M channel, where a frame would outlast the cycle
            mask = 0
            for ch in tt_ch:
                mask |= rng.choice([0, 1]) << ch
            vls[v] = ("rc", mask or 1 << tt_ch[0], rng.randrange(4))
            continue
        chans = [ch for ch in tt_ch if rng.random() < 0.6] or [rng.choice(tt_ch)]
        chans = [ch for ch in chans if rates[ch] == "10G" or len(per_ch[ch]) < 3]
        if not chans:
            vls[v] = ("rc", 1 << tt_ch[0], rng.randrange(4))
            continue
        for ch in chans:
            per_ch[ch].append(v)
        vls[v] = ("tt", sum(1 << ch for ch in chans), 0)
    disp = {}
    for ch in range(num_ch):
        vl_list = per_ch[ch][:]
        rng.shuffle(vl_list)
        # a rate change at the switch with a TT dispatch right at the boundary
        offs = pick_offsets(rng, len(vl_list), rates[ch], rates[ch] != prev_rates[ch]) \
            if vl_list else []
        modes = []
        for _ in offs:
            if rates[ch] == "10G":
                modes.append(rng.choice(["reserve", "shuffle", "shuffle", "preempt", "preempt"]))
            else:   # a shuffled TT frame at 1G could be 12 us late: reserve or preempt only
                modes.append(rng.choice(["reserve", "preempt", "preempt", "preempt"]))
        disp[ch] = sorted(zip(offs, vl_list, modes))
    bags = {v: rng.randrange(10000, period - 4000, 1000) for v, period in rc_periods().items()}
    return {"rates": rates, "vls": vls, "disp": disp, "bags": bags}


def rc_periods():
    return {10: 30000, 11: 100000, 12: 40000, 13: 100000, 14: 30000, 15: 100000, 16: 60000,
            17: 40000}


def rc_masks(num_ch):
    full = (1 << num_ch) - 1
    return {10: 1, 11: 2, 12: full, 13: 1 | (4 if num_ch == 3 else 2), 14: 1, 15: full, 16: full,
            17: 1}


def write_bank(c, bank, num_ch):
    for ch, r in enumerate(bank["rates"]):
        c.reg(f"rate{ch}", r)
    for ch in range(num_ch):
        for o, v, mode in bank["disp"][ch]:
            c.disp(ch, o, v, mode)
    for v in TT_VLS:
        cls, mask, prio = bank["vls"][v]
        if cls == "tt":
            c.vl(v, 0x0C00 + v, "tt", mask=mask, flags="tx")
        else:
            c.vl(v, 0x0C00 + v, "rc", mask=mask, flags="tx", prio=prio, bag=10000, jit=1000)
    masks = rc_masks(num_ch)
    for v, prio in RC_VLS:
        c.vl(v, 0x0C00 + v, "rc", mask=masks[v], flags="tx", prio=prio, bag=bank["bags"][v],
             jit=bank["bags"][v] // 10)


def gen(name, num_ch, seed, n_commits, ahead, fails, moves, title):
    rng = random.Random(seed)
    c = new_case(name, title)
    common_regs(c, ["10G"] * num_ch, ic_dur=CC)
    c.reg("commit_lead", COMMIT_LEAD)
    c.reg("transition", TRANSITION)
    c.reg("hol_timeout", 0)   # BE heads wait for a fit; refused replicas are q_drop
    if num_ch == 2:
        pools = [80, 64, 96, 0, 0, 0]
    else:
        pools = [240, 240, 480, 0, 0, 0]
    for i, cells in enumerate(pools):
        c.reg(f"pool_limit{i}", cells)
    for ch in range(num_ch):
        c.reg(f"ref_limit_be{ch}", 2)
    c.opt("bp_tx", 10)
    c.opt("rc_jitter", 500000)
    c.opt("be_drop", 1)
    c.opt("be_drop_len", 60)
    banks = {0: {"rates": ["10G"] * num_ch, "vls": {}, "disp": {}, "bags": {}}}
    # bank 0: every TT VL TT on ch0 (10G) at spread offsets
    b0 = banks[0]
    offs = pick_offsets(rng, len(TT_VLS), "10G")
    b0["disp"] = {ch: [] for ch in range(num_ch)}
    for o, v in zip(offs, TT_VLS):
        b0["vls"][v] = ("tt", 1, 0)
        b0["disp"][0].append((o, v, "reserve"))
    b0["bags"] = {v: 10000 for v in rc_periods()}
    for i in range(1, NBANK + 1):
        prev = banks[i - 1]["rates"]
        banks[i] = make_bank(rng, i, num_ch, prev)
    c.lines.append("# bank 0: the initial tables")
    write_bank(c, banks[0], num_ch)
    for i in range(1, NBANK + 1):
        c.lines.append(f"bank {i}")
        write_bank(c, banks[i], num_ch)
    c.lines.append("bank -")

    # commits: issued at offset 9000 of a cycle for `ahead` cycles later; the next one is issued
    # in the cycle its predecessor switched on (after TRANSITION)
    first = 12
    cyc = first
    switch = {}                   # cycle -> bank from that cycle on
    n_ok = 0
    for k in range(n_commits):
        issue = cyc * CC + 9000
        kind = fails.get(k, "ok")
        bank = 1 + n_ok % NBANK
        # a refused commit's status is read once its walk is over; the next one follows it
        if kind == "late":
            c.lines.append(f"commit {issue} {bank} {cyc + 1} late {issue + ahead * CC - 5000}")
            cyc += ahead
            continue
        if kind == "crc":
            c.lines.append(f"commit {issue} {bank} {cyc + ahead} crc {issue + ahead * CC - 5000}")
            cyc += ahead
            continue
        target = cyc + ahead
        if k < 2 and num_ch == 3:
            # the first shadow load into each bank writes every VL word (flight: 5,120, ~100 us)
            target += 2
        # leaving 100M: armed before any BE frame that could still run at 100M past the target
        # starts (a maximum frame is 123 us), so the scheduler's guard sees the new bank
        cur = banks[1 + (n_ok - 1) % NBANK] if n_ok else banks[0]
        if any(a == "100M" and b != "100M" for a, b in zip(cur["rates"], banks[bank]["rates"])):
            target = cyc + max(ahead, 8)
            # COMMIT_CYCLE rewritten to the next cycle 6 us before the target: the re-check
            # passes and nothing of the new bank has been staged yet
            move_at = target * CC - 6000
            c.lines.append(f"commit {issue} {bank} {target} move {move_at} {target + 1}")
            target += 1
        else:
            c.lines.append(f"commit {issue} {bank} {target} ok")
        switch[target] = bank
        n_ok += 1
        # flight: DONE and the next arming wait for the settle pass (about 27 us after the swap)
        cyc = target if num_ch == 2 else target + 1
    cycles = cyc + 4
    active = {}
    b = 0
    for x in range(cycles + 2):
        b = switch.get(x, b)
        active[x] = b
    end = cycles * CC

    # TT VLs: one write per cycle, clear of the VL's stagings in this cycle and the next
    lengths = {v: rng.randrange(64, 200) for v in TT_VLS}
    pending = {v: 0 for v in TT_VLS}   # frames admitted and not yet staged (upper bound)
    tt_times = []
    for x in range(1, cycles - 1):
        base = x * CC
        for v in TT_VLS:
            cls, _, _ = banks[active[x]]["vls"][v]
            nxt, _, _ = banks[active[x + 1]]["vls"][v]
            stag = []
            for y in (x, x + 1):
                bk = banks[active[y]]
                for ch in range(num_ch):
                    for o, vv, _ in bk["disp"].get(ch, []):
                        if vv == v:
                            stag.append(y * CC + o - LEAD)
            # the stagings since the last write consume what was pending
            if cls == "rc":
                pending[v] = 0
                if nxt == "tt":
                    continue     # an RC frame whose VL becomes TT is outside the rule
                t = base + SWAP_QUIET + rng.randrange(0, 3000)
                tt_times.append((t, "rc", v))
                continue
            ok = [t for t in range(base + SWAP_QUIET, base + CC - 1500, 100)
                  if all(not (s - ADMIT_BEFORE < t < s + ADMIT_AFTER) for s in stag)
                  and all(abs(t - u) >= 300 for u, _, _ in tt_times[-10:])]
            if not ok or pending[v] >= 1:
                pending[v] = 0 if any(base <= s < base + CC for s in stag) else pending[v]
                continue
            # a dispatch of this cycle (not one staged here for the next) takes it
            early = [t for t in ok if any(t + ADMIT_BEFORE <= s < base + CC - LEAD for s in stag)]
            if x in switch and early:
                ok = early   # the switch cycle's new entries get frames: the switch shows
            t = rng.choice(ok)
            tt_times.append((t, "tt", v))
            # staged in this cycle after t: sent; else it waits for the next staging
            pending[v] = 0 if any(t < s < base + CC for s in stag) else 1
    for t, cls, v in tt_times:
        c.host_frame(cls, v, t, vl_host_frame(0x0C00 + v, lengths[v], rng))
    for v, period in rc_periods().items():
        c.load("rc", v, rng.randrange(64, 160), period, rng.randrange(0, period), end)
    # BE: maximum frames and random lengths, together above line rate at 10G
    dest = ECHO.replace(":", "")
    full = (1 << num_ch) - 1
    c.lines.append(f"load be {full} {dest} 1514 1514 1400 {end}")
    c.lines.append(f"load be {full} {dest} 64 1514 1400 {end}")
    c.opt("commit_min", 50 if num_ch == 2 else 20)
    c.opt("load_min", 90)
    c.opt("load_from", first * CC)
    c.opt("load_to", (cycles - 2) * CC)
    c.opt("max_cycles", (end + 1000000) // 2)
    c.write()
    return n_ok


def main():
    # 58 commits: 52 good (5 of them moved to the next cycle while armed), 3 late, 3 bad CRC
    fails = {9: "late", 21: "crc", 30: "late", 38: "crc", 47: "late", 55: "crc"}
    n = gen("commit_load", 2, 91, 58, 2, fails, {5, 17, 26, 41, 52},
            "Commit target under full load: 58 commits, TT VL masks and classes, ch1 through "
            "every rate pair")
    print(f"commit_load: {n} good commits")
    # flight: the image walk takes about 72 us and the settle pass 27 us: a commit every 7 cycles
    fails = {7: "late", 15: "crc"}
    n = gen("commit_load_flight", 3, 92, 24, 6, fails, {4, 19},
            "Commit target under full load, three channels: 24 commits")
    print(f"commit_load_flight: {n} good commits")
    return 0


if __name__ == "__main__":
    sys.exit(main())
