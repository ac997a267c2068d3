import argparse
import json
import re
import sys
import threading

# PORT DOMAINS
# Every top-level input and output belongs to one clock, except the clocks
# themselves and the raw resets, which may reach only a reset synchronizer.
CLOCKS = {"clk_dp": "clk_dp", "clk_obs": "clk_obs"}
PORTS = [
    (re.compile(r"s_axis_orx_.*"), "clk_obs"),
    (re.compile(r"rst_(dp|obs)_n"), "async"),
    (re.compile(r".*"), "clk_dp"),
]

# RETIMED NETS
# The ORx controls are gated with the raw datapath reset pin, so that they are
# low from the first instant of a reset. The gate is taken as a clk_dp signal
# because a flop holds it low for two edges after the pin rises, and every
# flop that samples it is cleared while the pin is low.
RETIMED = {"orx_out_en": "clk_dp"}

# LISTED SYNCHRONIZERS
# A flop may sample another domain only where a rule names it. Each rule
# gives the sampling flop, the inputs of it that may cross, the sources
# allowed to reach them and whether logic may sit between.
RULES = [
    # Two-flop synchronizer of a level. Its first flop must see a flop of the
    # other domain with no logic between, so no glitch is ever sampled.
    ("fuj_sync", re.compile(r"(.*\.)?sy_meta_q"), {"D"}, re.compile(r".*"), False),
    # Reset synchronizer. The reset is asserted asynchronously from either
    # domain and released through the two flops, so only the clear crosses.
    ("fuj_rst_sync", re.compile(r"(.*\.)?rs_(meta|sync)_q"), {"ALOAD", "ARST", "CLR", "SET"},
     re.compile(r".*"), True),
    # FIFO read register. A word is read through the address multiplexer only
    # after its write pointer has passed two read-domain flops, so the storage
    # is stable when it is sampled.
    ("fuj_async_fifo", re.compile(r"(.*\.)?u_fifo\.af_rd_data_o"), {"D"},
     re.compile(r"(.*\.)?u_fifo\.af_mem_q"), True),
    # Edge marker, a timed crossing without a synchronizer. The clocks are in
    # phase at exactly 2:1, so the clk_obs toggle is sampled one clk_dp period
    # after it changes, with hold at the common edge. The marker and the logic
    # of the scheduler and ORx controls that use it are timed the same way.
    ("fuj_obs_edge", re.compile(r".*"), {"D", "EN"},
     re.compile(r"(.*\.)?u_obs_edge\.oe_toggle_q"), True),
    # Edge marker toggle, cleared by the datapath reset. Its release from the
    # clk_dp reset synchronizer is timed at the same edge relation.
    ("fuj_obs_edge reset", re.compile(r"(.*\.)?u_obs_edge\.oe_toggle_q"), {"ARST", "ALOAD"},
     re.compile(r"(.*\.)?u_rst_sync_dp\.rs_sync_q"), False),
]

FLOPS = {"$dff", "$dffe", "$adff", "$adffe", "$aldff", "$aldffe", "$sdff", "$sdffe",
         "$sdffce", "$dffsr", "$dffsre"}
BITWISE = {"$mux", "$and", "$or", "$xor", "$xnor", "$not", "$pos", "$buf", "$bweqx"}
IGNORED = {"$scopeinfo", "$meminit", "$meminit_v2", "$print", "$check", "$assert", "$cover"}


class Design:
    def __init__(self, module):
        self.names = {}
        for name, net in module["netnames"].items():
            for bit in net["bits"]:
                self.names.setdefault(bit, []).append(name.lstrip("\\"))
        self.cells = module["cells"]
        self.driver = {}
        self.cell_domains = {}
        self.sinks = []
        self.errors = []
        self.mem_domain = {}
        self.domain_of = {}
        self.clock_bits = {}
        for name, port in module["ports"].items():
            domain = CLOCKS.get(name) or next(d for p, d in PORTS if p.fullmatch(name))
            for bit in port["bits"]:
                if name in CLOCKS:
                    self.clock_bits[bit] = domain
                elif port["direction"] == "input":
                    self.driver[bit] = ("port", name, domain)
                else:
                    self.sinks.append((f"port {name}", {"D": [bit]}, domain))

        for name, domain in RETIMED.items():
            if name not in module["netnames"]:
                raise SystemExit(f"cdc: retimed net {name} is not found")
            for bit in module["netnames"][name]["bits"]:
                self.driver[bit] = ("flop", name, domain)

        cells = module["cells"]
        for name, cell in cells.items():
            if cell["type"] == "$memwr_v2":
                memid = cell["parameters"]["MEMID"].lstrip("\\")
                self.mem_domain.setdefault(memid, set()).add(self.clock(cell, name))
        for name, cell in cells.items():
            kind = cell["type"]
            conn = cell["connections"]
            dirs = cell.get("port_directions", {})
            if kind in IGNORED:
                continue
            if kind in FLOPS:
                domain = self.clock(cell, name)
                label = self.label(conn["Q"], name)
                for bit in conn["Q"]:
                    self.driver.setdefault(bit, ("flop", label, domain))
                inputs = {p: b for p, b in conn.items() if p not in ("CLK", "Q")}
                self.sinks.append((label, inputs, domain))
            elif kind == "$memwr_v2":
                memid = cell["parameters"]["MEMID"].lstrip("\\")
                inputs = {p: b for p, b in conn.items() if p != "CLK"}
                self.sinks.append((memid, inputs, self.clock(cell, name)))
            elif kind == "$memrd_v2":
                memid = cell["parameters"]["MEMID"].lstrip("\\")
                inputs = {p: conn[p] for p in ("EN", "ADDR", "ARST", "SRST")}
                if int(cell["parameters"]["CLK_ENABLE"], 2):
                    domain = self.clock(cell, name)
                    for other in self.mem_domain.get(memid, set()) - {domain}:
                        self.errors.append(f"{memid} ({domain}, read port) samples {memid} ({other}) directly")
                    for bit in conn["DATA"]:
                        self.driver[bit] = ("flop", memid, domain)
                    self.sinks.append((memid, inputs, domain))
                else:
                    # An asynchronous read passes its address through and adds
                    # the storage, which belongs to the domain that writes it.
                    sources = [b for p in ("ADDR",) for b in conn[p]]
                    for bit in conn["DATA"]:
                        self.driver[bit] = ("read", sources, memid)
            elif kind.startswith("$") and dirs:
                for port, direction in dirs.items():
                    if direction == "output":
                        for index, bit in enumerate(conn[port]):
                            self.driver.setdefault(bit, ("logic", name, index))
            else:
                raise SystemExit(f"cdc: cell {name} of type {kind} is not understood")

    def clock(self, cell, name):
        bits = cell["connections"]["CLK"]
        if len(bits) != 1 or bits[0] not in self.clock_bits:
            raise SystemExit(f"cdc: {name} is clocked by {self.label(bits)}, not by a clock port")
        return self.clock_bits[bits[0]]

    def label(self, bits, cell=""):
        # A flop is named after its register, which read_slang keeps in the
        # cell name, and otherwise after a net it drives.
        if "$driver$" in cell:
            return re.sub(r"\$flatten|\\", "", cell).replace("$driver$", "")
        names = self.names.get(bits[0], [])
        plain = [n for n in names if "$" not in n]
        return (plain or names or [str(bits[0])])[0]

    def inputs(self, name, index):
        # Input bits of a cell that reach output bit index. A bitwise cell is
        # taken bit by bit, any other one as a whole.
        cell = self.cells[name]
        conn = cell["connections"]
        width = len(conn["Y"]) if "Y" in conn else 0
        if cell["type"] in BITWISE and all(len(conn[p]) == width for p in ("A", "B") if p in conn):
            return [conn[p][index] for p in ("A", "B") if p in conn] + conn.get("S", [])
        if cell["type"] == "$pmux" and len(conn["A"]) == width:
            return [conn["A"][index]] + conn["B"][index::width] + conn["S"]
        dirs = cell["port_directions"]
        return [b for p, d in dirs.items() if d == "input" for b in conn[p]]

    def domains(self, bit):
        # Clock domains that reach a bit, memoized per bit and per whole cell.
        # A loop is reported by the elaboration check, so it is cut here.
        if isinstance(bit, str):
            return frozenset()
        if bit in self.domain_of:
            return self.domain_of[bit]
        if bit in self.clock_bits:
            raise SystemExit(f"cdc: clock {self.label([bit])} is used as data")
        self.domain_of[bit] = frozenset()
        entry = self.driver.get(bit)
        found = set()
        if entry is None:
            pass
        elif entry[0] in ("port", "flop"):
            found.add(entry[2])
        elif entry[0] == "read":
            found |= self.mem_domain.get(entry[2], set())
            for source in entry[1]:
                found |= self.domains(source)
        else:
            name = entry[1]
            whole = self.cells[name]["type"] not in BITWISE | {"$pmux"}
            if whole and name in self.cell_domains:
                found = self.cell_domains[name]
            else:
                for source in self.inputs(name, entry[2]):
                    found |= self.domains(source)
                if whole:
                    self.cell_domains[name] = found
        self.domain_of[bit] = frozenset(found)
        return self.domain_of[bit]

    def sources(self, bit, foreign, logic=False, seen=None):
        # Flops, memories and ports of a foreign domain that reach a bit, each
        # with whether logic lies between.
        seen = set() if seen is None else seen
        if isinstance(bit, str) or (bit, logic) in seen or not self.domains(bit) - {foreign}:
            return set()
        seen.add((bit, logic))
        entry = self.driver[bit]
        if entry[0] in ("port", "flop"):
            return {(entry[1], entry[2], logic)} if entry[2] != foreign else set()
        found = set()
        if entry[0] == "read":
            found |= {(entry[2], d, True) for d in self.mem_domain.get(entry[2], ()) if d != foreign}
            inputs = entry[1]
        else:
            inputs = self.inputs(entry[1], entry[2])
        for source in inputs:
            found |= self.sources(source, foreign, True, seen)
        return found


def main():
    parser = argparse.ArgumentParser(description="Clock-domain crossings outside the listed synchronizers")
    parser.add_argument("json")
    parser.add_argument("--top", required=True)
    args = parser.parse_args()
    module = json.load(open(args.json, encoding="utf-8"))["modules"][args.top]
    design = Design(module)

    errors = list(design.errors)
    allowed = {}
    for label, inputs, domain in design.sinks:
        for port, bits in inputs.items():
            for bit in bits:
                for source, source_domain, logic in design.sources(bit, domain):
                    rule = next((r for r in RULES if r[1].fullmatch(label)
                                 and port in r[2] and r[3].fullmatch(source)
                                 and (r[4] or not logic)), None)
                    if rule is None:
                        how = "through logic" if logic else "directly"
                        errors.append(f"{label} ({domain}, {port}) samples {source} ({source_domain}) {how}")
                    else:
                        allowed[rule[0]] = allowed.get(rule[0], 0) + 1

    for line in sorted(set(errors)):
        print(f"cdc: {line}")
    for clock in sorted(set(CLOCKS.values())):
        count = sum(1 for sink in design.sinks if sink[2] == clock and not sink[0].startswith("port "))
        print(f"cdc: {count} registers and memory ports on {clock}")
    for rule in RULES:
        print(f"cdc: {allowed.get(rule[0], 0)} crossing bits at {rule[0]}")
    if errors:
        print(f"cdc: {len(set(errors))} crossings outside the listed synchronizers")
        return 1
    if not all(allowed.get(rule[0]) for rule in RULES):
        print("cdc: a listed synchronizer is not found")
        return 1
    return 0


if __name__ == "__main__":
    # The cones are walked by recursion, which needs more than the default
    # stack on the full design.
    sys.setrecursionlimit(1000000)
    threading.stack_size(1 << 29)
    result = []

    def run():
        try:
            result.append(main())
        except SystemExit as stop:
            print(stop.code)
            result.append(1)

    worker = threading.Thread(target=run)
    worker.start()
    worker.join()
    sys.exit(result[0] if result else 1)
