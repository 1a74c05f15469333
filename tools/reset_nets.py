#!/usr/bin/env python3
"""Checks that every clear and preset pin of a flat netlist is driven, through
buffers and inverters only, by rst_ni, a constant, or the reset synchronizer."""
import re
import sys
from collections import Counter

CONTROL_PINS = {"RESETN", "SETN"}
OUTPUT_PINS = {"Y", "Q", "QN", "H", "L", "CON", "SN"}
KEYWORDS = {"module", "input", "output", "inout", "wire", "reg", "endmodule", "supply0", "supply1"}
SYNCHRONIZER = "u_reset_sync.sync_q"
RESET_PORT = "rst_ni"

INSTANCE = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$\[\]\.]*)\s*\((.*)\)\s*$", re.S)
PIN = re.compile(r"\.(\w+)\s*\(\s*(.*?)\s*\)\s*(?:,|$)", re.S)
ASSIGN = re.compile(r"^\s*assign\s+(\\\S+|[\w$\[\]\.]+)\s*=\s*(\\\S+|[\w$\[\]\.']+)\s*$", re.S)
CONSTANT = re.compile(r"^\d*'[bh][01]$")


def net_name(text):
    return text.strip()


def main():
    arguments = [word for word in sys.argv[1:] if word != "--unit"]
    unit = "--unit" in sys.argv[1:]
    if len(arguments) != 1:
        print("usage: reset_nets.py [--unit] NETLIST")
        return 2
    text = open(arguments[0]).read()
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    text = re.sub(r"//[^\n]*", "", text)

    drivers = {}
    aliases = {}
    controls = []
    unparsed = 0
    for statement in text.split(";"):
        body = statement.strip()
        if not body:
            continue
        # A module header ends at its port list, and endmodule may lead the next statement
        body = re.sub(r"^(endmodule\s*)+", "", body).strip()
        first = body.split(None, 1)[0] if body else ""
        if not body or first in KEYWORDS:
            continue
        if first == "assign":
            match = ASSIGN.match(body)
            if match:
                aliases[net_name(match.group(1))] = net_name(match.group(2))
            continue
        match = INSTANCE.match(body)
        if not match:
            unparsed += 1
            print(f"reset_nets: unparsed statement: {body[:120]}")
            continue
        cell, instance, pins = match.group(1), match.group(2).strip(), match.group(3)
        for pin, net in PIN.findall(pins):
            if "{" in net or not net:
                continue
            net = net_name(net)
            if pin in OUTPUT_PINS:
                drivers[net] = (cell, instance, pins)
            if pin in CONTROL_PINS:
                controls.append((instance, pin, net))

    def root(net):
        seen = set()
        while net not in seen:
            seen.add(net)
            if net == RESET_PORT or CONSTANT.match(net):
                return net
            if net in aliases:
                net = aliases[net]
                continue
            if net not in drivers:
                return None
            cell, instance, pins = drivers[net]
            if cell.startswith(("TIEHI", "TIELO")):
                return "tie"
            if SYNCHRONIZER in instance and cell.startswith("DFF"):
                return "synchronizer"
            if cell.startswith(("BUF", "INV", "HB", "CKINV")):
                inputs = dict(PIN.findall(pins))
                net = net_name(inputs.get("A", ""))
                continue
            return f"{cell} {instance}"
        return None

    roots = Counter()
    bad = []
    for instance, pin, net in controls:
        source = root(net)
        if source in (RESET_PORT, "tie", "synchronizer") or (source and CONSTANT.match(source)):
            roots[source if not CONSTANT.match(source) else "constant"] += 1
        else:
            bad.append((instance, pin, net, source))

    for instance, pin, net, source in bad[:20]:
        print(f"reset_nets: {instance}/{pin} on {net} comes from {source or 'no driver'}")
    summary = ", ".join(f"{count} from {name}" for name, count in sorted(roots.items()))
    print(f"reset_nets: {len(controls)} clear and preset pins: {summary}; {len(bad)} through logic, "
          f"{unparsed} unparsed")
    # A unit alone has no synchronizer, and its clears come from rst_ni
    if not controls or bad or unparsed or (roots["synchronizer"] == 0 and not unit):
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
