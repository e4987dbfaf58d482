#!/usr/bin/env python3
import argparse
import json
import re
import sys

# RULES
# Each event input may end only at the flops listed for it, each with the most
# logic cells allowed on any path there. A multiplexer entered through a data
# port is not counted. One entered through its select is, and so is a flop or
# memory pin other than its data.
FIFO_STORAGE = ("FIFO storage", r"u_ingress\.u_event_fifo\.mem_r\[\d+\]$")
ISSUE_REGISTER = ("issue register", r"u_ingress\.cand_r\.\w+(\[\d+\])?$")
RESYNC_PENDING = ("resync pending", r"u_ingress\.resync_pending_r$")
DATA_RULE = [FIFO_STORAGE + (0,), ISSUE_REGISTER + (0,)]

# The feed ID also clears its own feed's pending RESYNC on an accepted beat,
# through a 2-bit decode.
TID_LOGIC = 3

# Valid may reach the FIFO write enables and pointers, the issue-register
# valid, the resync flags and the ready flop, which takes the FIFO count.
VALID_LOGIC = 6

RULES = {
    "i_ev_tvalid": [
        FIFO_STORAGE + (VALID_LOGIC,),
        ("FIFO write pointer and count", r"u_ingress\.u_event_fifo\.(wr_ptr_r|count_r)$",
         VALID_LOGIC),
        ("issue-register valid", r"u_ingress\.cand_valid_r$", VALID_LOGIC),
        RESYNC_PENDING + (VALID_LOGIC,),
        ("ready", r"u_ingress\.tready_r$", VALID_LOGIC),
    ],
    "i_ev_tid": DATA_RULE + [RESYNC_PENDING + (TID_LOGIC,)],
    "i_ev_tdata": DATA_RULE,
    "i_ev_tuser": DATA_RULE,
}
PORT_PREFIX = "i_ev_"

# CELL CLASSES
FLOPS = {
    "$dff", "$dffe", "$sdff", "$sdffe", "$sdffce", "$adff", "$adffe", "$aldff",
    "$aldffe", "$dffsr", "$dffsre", "$ff",
}
FLOP_DATA_PORTS = {"D", "AD"}
MUXES = {"$mux", "$pmux", "$bwmux", "$bmux", "$demux"}
BUFFERS = {"$pos", "$buf"}


def count(number, noun):
    return f"{number} {noun}" if number == 1 else f"{number} {noun}s"


def width(cell, port):
    return len(cell["connections"][port])


def bit_name(netnames, bit):
    best = None
    for name, index in netnames.get(bit, ()):
        if best is None or len(name) < len(best[0]):
            best = (name, index)
    return f"{best[0]}[{best[1]}]" if best else f"bit {bit}"


def cell_label(name, cell):
    source = cell.get("attributes", {}).get("src", "no source")
    return f"{cell['type']} {name} ({source})"


class CheckError(Exception):
    pass


class Netlist:

    def __init__(self, module):
        self.cells = module["cells"]
        self.readers = {}
        self.netnames = {}
        self.output_bits = {}
        self.flop_names = {}

        for name, net in module["netnames"].items():
            if net.get("hide_name"):
                continue
            for index, bit in enumerate(net["bits"]):
                if isinstance(bit, int):
                    self.netnames.setdefault(bit, []).append((name, index))

        for name, port in module["ports"].items():
            if port["direction"] != "input":
                for index, bit in enumerate(port["bits"]):
                    if isinstance(bit, int):
                        self.output_bits[bit] = f"{name}[{index}]"

        for name, cell in self.cells.items():
            directions = cell.get("port_directions", {})
            for port, bits in cell["connections"].items():
                if directions.get(port) != "input":
                    continue
                for index, bit in enumerate(bits):
                    if isinstance(bit, int):
                        self.readers.setdefault(bit, []).append((name, port, index))

    def flop_name(self, name, cell):
        if name not in self.flop_names:
            if cell["type"] in ("$memwr_v2", "$memrd_v2"):
                label = cell["parameters"]["MEMID"].lstrip("\\")
            elif name.startswith("$driver$"):
                label = name[len("$driver$"):]
            else:
                q_bits = [b for b in cell["connections"].get("Q", []) if isinstance(b, int)]
                label = bit_name(self.netnames, q_bits[0]).rsplit("[", 1)[0] if q_bits else name
            self.flop_names[name] = label
        return self.flop_names[name]

    def outputs(self, cell):
        directions = cell.get("port_directions", {})
        return [b for port, bits in cell["connections"].items()
                if directions.get(port) == "output" for b in bits if isinstance(b, int)]

    def step(self, name, port, index):
        """Classify one cell input: ('end', flop, cost) or ('through', bits, cost)."""
        cell = self.cells[name]
        kind = cell["type"]

        if kind in FLOPS:
            return "end", self.flop_name(name, cell), 0 if port in FLOP_DATA_PORTS else 1
        if kind == "$memwr_v2":
            return "end", self.flop_name(name, cell), 0 if port == "DATA" else 1
        if kind == "$memrd_v2" and int(cell["parameters"]["CLK_ENABLE"], 2):
            return "end", self.flop_name(name, cell), 1

        y_bits = cell["connections"].get("Y", [])
        if kind in BUFFERS and width(cell, port) == len(y_bits):
            return "through", [y_bits[index]], 0
        if kind in MUXES:
            y_width = len(y_bits)
            if kind in ("$mux", "$bwmux") and port in ("A", "B"):
                return "through", [y_bits[index]], 0
            if kind == "$bwmux" and port == "S":
                return "through", [y_bits[index]], 1
            if kind in ("$pmux", "$bmux") and port in ("A", "B"):
                return "through", [y_bits[index % y_width]], 0
            if kind == "$demux" and port == "A":
                a_width = width(cell, "A")
                return "through", y_bits[index % a_width::a_width], 0
        return "through", self.outputs(cell), 1


class Walk:
    """Longest path in logic cells from a bit to every flop it reaches."""

    def __init__(self, netlist):
        self.netlist = netlist
        self.memo = {}
        self.active = set()

    def reach(self, bit):
        if bit in self.memo:
            return self.memo[bit]
        if bit in self.active:
            raise CheckError(f"combinational loop through {bit_name(self.netlist.netnames, bit)}")
        self.active.add(bit)

        # Each end maps to (logic cells, first logic cell on that path)
        ends = {}

        def merge(end, cost, first):
            if end not in ends or cost > ends[end][0]:
                ends[end] = (cost, first)

        if bit in self.netlist.output_bits:
            merge(("output port", self.netlist.output_bits[bit]), 0, None)
        for name, port, index in self.netlist.readers.get(bit, ()):
            action, target, cost = self.netlist.step(name, port, index)
            here = name if cost else None
            if action == "end":
                merge(("flop", f"{target} ({port})"), cost, here)
                continue
            if not target:
                merge(("sink", name), cost, here)
                continue
            for out in target:
                for end, (below, first) in self.reach(out).items():
                    merge(end, cost + below, here or first)

        self.active.discard(bit)
        self.memo[bit] = ends
        return ends


# CHECK
def check(module):
    netlist = Netlist(module)
    walk = Walk(netlist)
    errors = []
    summary = []

    ports = {name: port for name, port in module["ports"].items()
             if name.startswith(PORT_PREFIX) and port["direction"] == "input"}
    for name in RULES:
        if name not in ports:
            errors.append(f"{name}: no such input port")
    for name in sorted(ports):
        rule = RULES.get(name, DATA_RULE)
        patterns = [(label, re.compile(pattern), limit) for label, pattern, limit in rule]
        reached = {label: set() for label, _, _ in rule}
        deepest = {label: 0 for label, _, _ in rule}
        bad = []

        for index, bit in enumerate(ports[name]["bits"]):
            where = f"{name}[{index}]"
            if not isinstance(bit, int):
                bad.append(f"{where} is tied to {bit}")
                continue
            ends = walk.reach(bit)
            flops = 0
            for (kind, end), (cost, first) in sorted(ends.items()):
                via = ""
                if first is not None:
                    via = f", first logic cell {cell_label(first, netlist.cells[first])}"
                logic = count(cost, "logic cell")
                if kind != "flop":
                    bad.append(f"{where} reaches {kind} {end} through {logic}{via}")
                    continue
                flop = end.rsplit(" (", 1)[0]
                match = next((p for p in patterns if p[1].search(flop)), None)
                if match is None:
                    bad.append(f"{where} reaches flop {end}, which is not allowed for it,"
                               f" through {logic}{via}")
                elif cost > match[2]:
                    bad.append(f"{where} reaches {match[0]} flop {end} through {logic},"
                               f" more than {match[2]}{via}")
                else:
                    flops += 1
                    reached[match[0]].add(flop)
                    deepest[match[0]] = max(deepest[match[0]], cost)
            if flops == 0:
                bad.append(f"{where} reaches no allowed flop")

        errors.extend(bad)
        for label, _, _ in rule:
            if not reached[label]:
                errors.append(f"{name}: no bit reaches the {label}, so the rule no longer"
                              " matches the design")
        parts = ", ".join(
            f"{label} ({count(len(reached[label]), 'register')},"
            f" {count(deepest[label], 'logic cell')})" for label, _, _ in rule)
        summary.append(f"{name} ({count(len(ports[name]['bits']), 'bit')}): {parts}")

    return summary, errors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("json", help="flattened design from write_json")
    parser.add_argument("--top", default="qlb_top")
    args = parser.parse_args()

    with open(args.json) as handle:
        design = json.load(handle)
    module = design["modules"].get(args.top)
    if module is None:
        sys.exit(f"event port: module {args.top} not in {args.json}")
    if any(not cell["type"].startswith("$") for cell in module["cells"].values()):
        sys.exit(f"event port: {args.top} is not flat")

    # The walk recurses once per cell on a path
    sys.setrecursionlimit(20000)
    try:
        summary, errors = check(module)
    except CheckError as error:
        sys.exit(f"event port: {error}")
    for line in summary:
        print(f"event port: {line}")
    if errors:
        shown = 20
        for line in errors[:shown]:
            print(f"event port: FAIL {line}", file=sys.stderr)
        if len(errors) > shown:
            print(f"event port: FAIL and {len(errors) - shown} more", file=sys.stderr)
        sys.exit(f"event port: {count(len(errors), 'failure')}")
    print("event port: every event input ends at its allowed flops")


if __name__ == "__main__":
    main()
