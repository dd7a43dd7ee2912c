#!/usr/bin/env python3
"""Find the nets of a flattened km_top netlist that carry the signals the top-level testbench
probes, and write km_gate_probes.svh (assigns in dv/gate/km_gate_top.sv) and a summary.
usage: probes.py <netlist.v> <out dir>"""
import re
import sys

# Probed signals (bench widths), their fields, and the names the flow may have given their bits:
# a register's wire and flop take the register's name (synth.tcl's renames -wire) or, once
# flattened, the name of an alias: the km_top net or the output port of the unit that drives it.
TIME_W = 277  # km_time_t, lsb first: sync_ok, cc_pulse, cc_start, cc_num, cc_valid, ic_pulse,
#               ic_start, ic_num, ic_valid, frac, ns
TIME_WHOLE = ["time_all_time", "u_time_base.time_all_time_o", "u_time_base.time_q"]
TIME_FIELDS = {  # name: (lsb, width, register in km_time_base)
    "sync_ok": (0, 1, None),
    "cc_pulse": (1, 1, None),
    "cc_start": (2, 64, "u_time_base.cc_start_q"),
    "cc_num": (66, 32, "u_time_base.cc_num_q"),
    "cc_valid": (98, 1, "u_time_base.cc_valid_q"),
    "ic_pulse": (99, 1, None),
    "ic_start": (100, 64, "u_time_base.ic_start_q"),
    "ic_num": (164, 32, "u_time_base.ic_num_q"),
    "ic_valid": (196, 1, "u_time_base.ic_valid_q"),
    "frac": (197, 16, None),
    "ns": (213, 64, None),
}
# signal: (width, {field: (lsb, width, register or None)}); WHOLE: names of the whole signal
SIGNALS = {
    "time_all_time": (TIME_W, TIME_FIELDS),
    "host_all_bank": (36, {"transition": (0, 1, None),
                           "swap": (1, 1, "u_host_if.u_commit.swap_q"),
                           "target_cc": (2, 32, "u_host_if.u_commit.target_q"),
                           "armed": (34, 1, None),
                           "active": (35, 1, "u_host_if.u_commit.active_q")}),
    "host_all_tbus": (58, {"req": (0, 58, None)}),
    "sta_host_tbus": (36, {"rsp": (0, 36, None)}),
    "all_host_tbus": (36, {"rsp": (0, 36, None)}),
}
WHOLE = {
    "time_all_time": TIME_WHOLE,
    "host_all_bank": ["host_all_bank", "u_host_if.host_all_bank_o", "u_host_if.u_commit.bank_o"],
    "host_all_tbus": ["host_all_tbus", "u_host_if.host_all_tbus_o",
                      "u_host_if.u_ctl.host_all_tbus_o",
                      "u_host_if.u_ctl.u_tbus.host_all_tbus_o", "u_host_if.u_ctl.u_tbus.req_q"],
    "sta_host_tbus": ["sta_host_tbus", "u_stats.sta_host_tbus_o", "u_stats.rsp_q"],
    # the OR of every owner's response: combinational, so a flattened netlist may not name it
    "all_host_tbus": ["all_host_tbus", "u_host_if.all_host_tbus_i",
                      "u_host_if.u_ctl.all_host_tbus_i", "u_host_if.u_ctl.u_tbus.all_host_tbus_i"],
}

WIRE_RE = re.compile(r"^\s*(?:wire|input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;")
CELL_RE = re.compile(r"^\s*(\w+_ASAP7_75t_R)\s+(\\\S+|\w+)\s*\(")
PIN_RE = re.compile(r"\.(QN|Q)\(([^()]*?)\s*\)")
BIT_RE = re.compile(r"^(.*)\[(\d+)\]$")


def ident(name):
    """A netlist name as it must be written in a hierarchical reference."""
    return name if re.fullmatch(r"[A-Za-z_]\w*", name) else "\\" + name + " "


def split_bit(name):
    m = BIT_RE.match(name)
    return (m.group(1), int(m.group(2))) if m else (name, None)


def read_netlist(path):
    wires = {}  # base -> {bit or None: reference}
    flops = {}  # base -> {bit or None: reference}
    cell = None
    with open(path) as f:
        for line in f:
            m = WIRE_RE.match(line)
            if m:
                name = m.group(3).lstrip("\\")
                if m.group(1) is not None:
                    msb, lsb = int(m.group(1)), int(m.group(2))
                    bits = wires.setdefault(name, {})
                    for b in range(min(msb, lsb), max(msb, lsb) + 1):
                        bits[b] = f"u_netlist.{ident(name)}[{b}]"
                else:
                    base, bit = split_bit(name)
                    wires.setdefault(base, {})[bit] = f"u_netlist.{ident(name)}"
                continue
            m = CELL_RE.match(line)
            if m:
                cell = (m.group(1), m.group(2).lstrip("\\"))
            if cell and "DFF" in cell[0]:
                m = PIN_RE.search(line)
                if m:
                    reg = cell[1].split("$")[0]  # name[bit]$_DFF..._ from renames -wire
                    base, bit = split_bit(reg)
                    net = m.group(2)
                    ref = f"u_netlist.{net} " if net.startswith("\\") else f"u_netlist.{net}"
                    flops.setdefault(base, {})[bit] = ("~" if m.group(1) == "QN" else "") + ref
            if line.rstrip().endswith(");"):
                cell = None
    return wires, flops


def lookup(table, base, bit, width):
    bits = table.get(base)
    if bits is None:
        return None
    if width == 1 and bit == 0 and None in bits:
        return bits[None]
    return bits.get(bit)


def main():
    netlist, out = sys.argv[1], sys.argv[2]
    wires, flops = read_netlist(netlist)
    lines = [f"// Written by dv/gate/probes.py from {netlist.split('/')[-1]}: testbench probes "
             "on the netlist's nets; a bit the netlist does not hold is 0."]
    summary = []
    ns_complete = True
    for sig, (width, fields) in SIGNALS.items():
        lines.append(f"initial if ($bits({sig}) != {width}) "
                     f"$fatal(1, \"dv/gate/probes.py: {sig} is not {width} bits\");")
        for field, (lsb, fwidth, reg) in fields.items():
            found = 0
            for j in range(fwidth):
                k = lsb + j
                ref = None
                cands = ([(reg, j, 1 if fwidth == 1 else fwidth)] if reg else []) + \
                        [(name, k, width) for name in WHOLE[sig]]
                for name, bit, w in cands:
                    ref = lookup(wires, name, bit, w) or lookup(flops, name, bit, w)
                    if ref:
                        break
                if ref:
                    found += 1
                    lines.append(f"assign {sig}[{k}] = {ref};")
                else:
                    lines.append(f"assign {sig}[{k}] = 1'b0;")
            summary.append(f"{sig}.{field}: {found} of {fwidth} bits found")
            if sig == "time_all_time" and field == "ns" and found != fwidth:
                ns_complete = False
    with open(f"{out}/km_gate_probes.svh", "w") as f:
        f.write("\n".join(lines) + "\n")
    with open(f"{out}/probes.txt", "w") as f:
        f.write("\n".join(summary) + "\n")
        f.write(f"time probe: {'yes' if ns_complete else 'no (local time estimated)'}\n")
    print("\n".join(summary))
    return 0 if ns_complete else 3


if __name__ == "__main__":
    sys.exit(main())
