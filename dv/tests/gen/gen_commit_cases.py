#!/usr/bin/env python3
"""Writes the directed commit and host-interface cases (TT pops at the swap, a target moved or
refused within LEAD after a settle, out-of-range VL fields, accesses right after reset) in
dv/tests/cases with scapy; helpers and record format as gen_cases.py."""
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from gen_cases import Case, common_regs, vl_host_frame  # noqa: E402

GEN = "dv/tests/gen/gen_commit_cases.py"
CC = 20000
LEAD = 2000
# writes at 5 us before the target: inside COMMIT_LEAD (18 us), before the point of no return
# (LEAD + 128 ns before the target); a frozen write lands 1 us before it
WRITE_BEFORE = 5000
FROZEN_BEFORE = 1000


def new_case(name, title):
    c = Case(name, title)
    c.lines[1] = f"# written by {GEN}; do not edit"
    return c


def commit_regs(c):
    common_regs(c, ["10G", "10G"], ic_dur=CC)
    c.reg("commit_lead", 18000)
    c.reg("transition", 6000)
    c.opt("bp_tx", 10)


def gen_swap_pop():
    """VL 5 changes channel at every commit; its first new dispatch is LEAD + d after the
    boundary, d from -8 to +20 ns, so it is staged in the cycles around the swap. The frame
    written after its last old dispatch must leave at that first new dispatch."""
    rng = random.Random(71)
    c = new_case("commit_swap_pop", "TT VL moved between channels, first new dispatch staged "
                 "at the swap")
    commit_regs(c)
    deltas = list(range(-8, 22, 2))  # 15 table sets
    c.lines.append("# bank 0: VL 5 on ch0 at 10 us, VL 7 on both channels")
    c.disp(0, 6000, 7)
    c.disp(0, 10000, 5)
    c.disp(1, 6000, 7)
    c.vl(5, 0x0B05, "tt", mask=1, flags="tx")
    c.vl(7, 0x0B07, "tt", mask=3, flags="tx")
    for k, d in enumerate(deltas):
        ch = (k + 1) % 2      # bank 1 moves VL 5 to ch1, bank 2 back to ch0, ...
        c.lines.append(f"bank {k + 1}")
        c.disp(ch, LEAD + d, 5)
        c.disp(0, 6000, 7)
        c.disp(1, 6000, 7)
        c.vl(5, 0x0B05, "tt", mask=1 << ch, flags="tx")
        c.vl(7, 0x0B07, "tt", mask=3, flags="tx")
    c.lines.append("bank -")
    first = 12
    for k in range(len(deltas)):
        cyc = first + 2 * k
        c.lines.append(f"commit {cyc * CC + 9000} {k + 1} {cyc + 2} ok")
    cycles = first + 2 * len(deltas) + 4
    # written at 12 us of every cycle: after each bank's dispatch of VL 5 (at most 10 us), far
    # from its staging
    for x in range(1, cycles - 1):
        c.host_frame("tt", 5, x * CC + 12000, vl_host_frame(0x0B05, rng.randrange(64, 300), rng))
        c.host_frame("tt", 7, x * CC + 14000, vl_host_frame(0x0B07, rng.randrange(64, 300), rng))
    c.opt("commit_min", len(deltas))
    c.opt("max_cycles", (cycles * CC + 1000000) // 2)
    c.write()


def gen_cc_len():
    """As tb_commit_recheck_lead, but 5 us before the target (before the point of no return)
    IC_DUR is written to 25 us and straight back (within one integration cycle, so the cycles
    keep their length): the commit fails with code 13, nothing switches, and the next good
    commit sends no stale copy."""
    rng = random.Random(78)
    c = new_case("commit_cc_len", "Cycle length written while a commit is armed")
    commit_regs(c)
    lead_undo_tables(c)
    first = 12
    cyc = first
    for _ in range(3):
        target = cyc + 2
        c.lines.append(f"commit {cyc * CC + 9000} 1 {target} cclen "
                       f"{target * CC - WRITE_BEFORE} 25000")
        cyc = target + 1
        c.lines.append(f"commit {cyc * CC + 9000} 1 {cyc + 2} ok")
        cyc += 2
        c.lines.append(f"commit {cyc * CC + 9000} 0 {cyc + 2} ok")
        cyc += 2
    lead_undo_traffic(c, cyc + 4, rng)


def lead_undo_tables(c):
    c.lines.append("# bank 0: VL 9 on ch0, VL 7 on both channels")
    c.disp(0, 500, 9)
    c.disp(0, 6000, 7)
    c.disp(1, 6000, 7)
    c.vl(9, 0x0B09, "tt", mask=1, flags="tx")
    c.vl(7, 0x0B07, "tt", mask=3, flags="tx")
    c.lines.append("bank 1")
    c.disp(0, 500, 9)
    c.disp(0, 6000, 7)
    c.disp(1, 6000, 7)
    c.disp(1, 15000, 9)
    c.vl(9, 0x0B09, "tt", mask=3, flags="tx")
    c.vl(7, 0x0B07, "tt", mask=3, flags="tx")
    c.lines.append("bank -")


def lead_undo_traffic(c, cycles, rng):
    # VL 9 at 10 us: after its ch0 staging (-1.5 us), well before ch1's (13 us) and the pops
    # before a target, so no frame is admitted between a settle and the rewrite
    for x in range(1, cycles - 1):
        c.host_frame("tt", 9, x * CC + 10000, vl_host_frame(0x0B09, rng.randrange(64, 300), rng))
        c.host_frame("tt", 7, x * CC + 3000, vl_host_frame(0x0B07, rng.randrange(64, 300), rng))
    c.opt("max_cycles", (cycles * CC + 1000000) // 2)
    c.write()


def gen_lead_undo(name, move):
    """VL 9 on ch0 at 500 ns in bank 0; bank 1 adds ch1 at 15 us. 5 us before the target,
    inside COMMIT_LEAD but before the point of no return, COMMIT_CYCLE is rewritten: two cycles
    later (move, the re-check passes) or to the target itself (refused, 5 us < COMMIT_LEAD).
    Nothing of bank 1 may show before the swap that does happen: no VL 9 frame on ch1 but at
    bank 1's own dispatches, none lost or sent twice. The move case ends with a commit whose
    COMMIT_CYCLE and IC_DUR writes, 1 us before the target, are past the point of no return:
    both answer ERR, COMMIT_STATUS shows ARMED and FROZEN, and the swap lands on the target."""
    rng = random.Random(72 if move else 73)
    kind = "move" if move else "movefail"
    c = new_case(name, "Commit target " + ("moved to a later cycle" if move else "refused on "
                 "the re-check") + " within LEAD after a settle")
    commit_regs(c)
    lead_undo_tables(c)
    # three rounds: bank 1 armed for T, rewritten 5 us before T; then back to bank 0 by an
    # ordinary commit (after a move) or bank 1 for real (after a refusal), and bank 0 again
    first = 12
    cyc = first
    for _ in range(3):
        target = cyc + 2
        if move:
            c.lines.append(f"commit {cyc * CC + 9000} 1 {target} move "
                           f"{target * CC - WRITE_BEFORE} {target + 2}")
            cyc = target + 2
            c.lines.append(f"commit {cyc * CC + 9000} 0 {cyc + 2} ok")
            cyc += 2
        else:
            c.lines.append(f"commit {cyc * CC + 9000} 1 {target} movefail "
                           f"{target * CC - WRITE_BEFORE} {target}")
            cyc = target + 1
            c.lines.append(f"commit {cyc * CC + 9000} 1 {cyc + 2} ok")
            cyc += 2
            c.lines.append(f"commit {cyc * CC + 9000} 0 {cyc + 2} ok")
            cyc += 2
    if move:  # writes past the point of no return: refused, the swap stays on the target
        target = cyc + 2
        c.lines.append(f"commit {cyc * CC + 9000} 1 {target} frozen "
                       f"{target * CC - FROZEN_BEFORE} {target + 2} 25000")
        cyc = target + 1
        c.lines.append(f"commit {cyc * CC + 9000} 0 {cyc + 2} ok")
        cyc += 2
    lead_undo_traffic(c, cyc + 4, rng)


def gen_host_vl_range():
    """TT and RC host frames whose VL field is NUM_VL (64) or more, beside good ones: each is
    dropped and counted tx_vl_drop on channel 0; no VL counter moves, even where the low bits
    of the field name a configured VL."""
    rng = random.Random(74)
    c = new_case("host_vl_range", "Host frames with a VL field past NUM_VL")
    common_regs(c, ["10G", "10G"], ic_dur=CC)
    c.opt("bp_tx", 10)
    c.disp(0, 5000, 5)
    c.disp(1, 5040, 5)
    c.vl(5, 0x0B05, "tt", mask=3, flags="tx")
    c.vl(6, 0x0B06, "rc", mask=3, flags="tx", bag=4000, jit=400)
    cycles = 12
    for x in range(1, cycles - 1):
        base = x * CC
        c.host_frame("tt", 5, base + 9000, vl_host_frame(0x0B05, rng.randrange(64, 300), rng))
        c.host_frame("rc", 6, base + 9500, vl_host_frame(0x0B06, rng.randrange(64, 300), rng))
        # 64 + 5 and 128 + 6 alias VLs 5 and 6 on the low six bits; 1023 is the largest index
        c.host_frame("tt", 64 + 5, base + 11000, vl_host_frame(0x0B05, 100, rng))
        c.host_frame("rc", 128 + 6, base + 12000, vl_host_frame(0x0B06, 100, rng))
        c.host_frame("tt", 1023, base + 13000, vl_host_frame(0x0BFF, 100, rng))
    c.opt("max_cycles", (cycles * CC + 500000) // 2)
    c.write()


def gen_wb_early(name, mode):
    """Register and VL-table accesses while reset is held (mode 2, the master live) or from the
    first cycle after it (mode 1, inside the table owners' clear), then TT traffic."""
    rng = random.Random(75)
    c = new_case(name, "Host accesses " + ("while reset is held" if mode == 2 else
                 "from the first cycle after reset, inside the table clear"))
    common_regs(c, ["10G", "10G"], ic_dur=CC)
    c.opt("wb_early", mode)
    c.disp(0, 5000, 5)
    c.disp(1, 5040, 5)
    c.vl(5, 0x0C05, "tt", mask=3, flags="tx")
    cycles = 8
    for x in range(1, cycles - 1):
        c.host_frame("tt", 5, x * CC + 9000, vl_host_frame(0x0C05, rng.randrange(64, 300), rng))
    c.opt("max_cycles", (cycles * CC + 500000) // 2)
    c.write()


def gen_ref_limit():
    """VL 9 widens ch0 -> both at each commit to bank 1; its frame written after its last old
    dispatch is settled by its first new pop (ch0, 1.5 us before the target), which adds a copy
    on ch1. There VL 7 and VL 8 hold two staged frames (19.0 and 19.4 us) against a TT
    reference limit of 2: the copy is refused and counted q_drop; the frame leaves on ch0
    only. Back to bank 0 two cycles later; four rounds."""
    rng = random.Random(77)
    c = new_case("commit_ref_limit", "Copies added at a commit refused at the TT reference limit")
    commit_regs(c)
    c.reg("ref_limit_tt1", 2)
    for bank in (0, 1):
        c.lines.append("# bank 0: VL 9 on ch0" if bank == 0 else "bank 1")
        c.disp(0, 500, 9)
        if bank:
            c.disp(1, 15000, 9)
        c.disp(1, 19000, 7)
        c.disp(1, 19400, 8)
        c.vl(9, 0x0B09, "tt", mask=3 if bank else 1, flags="tx")
        c.vl(7, 0x0B07, "tt", mask=2, flags="tx")
        c.vl(8, 0x0B08, "tt", mask=2, flags="tx")
    c.lines.append("bank -")
    first = 12
    cyc = first
    for _ in range(4):
        c.lines.append(f"commit {cyc * CC + 9000} 1 {cyc + 2} ok")
        c.lines.append(f"commit {(cyc + 2) * CC + 9000} 0 {cyc + 4} ok")
        cyc += 4
    cycles = cyc + 4
    for x in range(1, cycles - 1):
        base = x * CC
        # VL 9 after its ch0 staging (-1.5 us), before ch1's (13 us) and the ch1 frames below
        c.host_frame("tt", 9, base + 10000, vl_host_frame(0x0B09, rng.randrange(64, 200), rng))
        # VL 7 and 8 after VL 9 has left on ch1 (15 us), staged at 17.0 and 17.4 us
        c.host_frame("tt", 7, base + 16000, vl_host_frame(0x0B07, rng.randrange(64, 200), rng))
        c.host_frame("tt", 8, base + 16300, vl_host_frame(0x0B08, rng.randrange(64, 200), rng))
    c.opt("max_cycles", (cycles * CC + 1000000) // 2)
    c.write()


def gen_count_codes():
    """Images whose dispatch or acceptance count is one past the table (NUM_SCHED + 1, NUM_ACC
    + 1) on one channel: refused with codes 2 and 5 and that channel, nothing switches; good
    commits between them switch."""
    rng = random.Random(79)
    c = new_case("commit_count", "Commit images with a dispatch or acceptance count past the table")
    commit_regs(c)
    c.lines.append("# bank 0: VL 7 on both channels")
    c.disp(0, 6000, 7)
    c.disp(1, 6000, 7)
    c.vl(7, 0x0B07, "tt", mask=3, flags="tx")
    c.lines.append("bank 1")
    c.disp(0, 8000, 7)
    c.disp(1, 8000, 7)
    c.vl(7, 0x0B07, "tt", mask=3, flags="tx")
    c.lines.append("bank -")
    cyc = 12
    for code, ch in ((2, 1), (5, 0), (2, 0), (5, 1)):
        c.lines.append(f"commit {cyc * CC + 9000} 1 {cyc + 2} code{code}:{ch}")
        cyc += 2
        c.lines.append(f"commit {cyc * CC + 9000} {(cyc // 4) % 2} {cyc + 2} ok")
        cyc += 3
    for x in range(1, cyc + 2):
        c.host_frame("tt", 7, x * CC + 14000, vl_host_frame(0x0B07, rng.randrange(64, 300), rng))
    c.opt("max_cycles", ((cyc + 4) * CC + 1000000) // 2)
    c.write()


def main():
    gen_ref_limit()
    gen_host_vl_range()
    gen_wb_early("wb_reset", 2)
    gen_wb_early("wb_early", 1)
    gen_swap_pop()
    gen_lead_undo("commit_move_lead", True)
    gen_lead_undo("commit_recheck_lead", False)
    gen_cc_len()
    gen_count_codes()
    return 0


if __name__ == "__main__":
    sys.exit(main())
