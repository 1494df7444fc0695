#!/usr/bin/env python3
"""Combinational paths from the inputs to the outputs of each unit of drn_top, from a Yosys JSON netlist.

Word-level cells other than the bitwise ones and the multiplexers count every output bit as
depending on every input bit, so a reported path may be absent from the gates, but none is missed.
"""

import json
import re
import sys

SEQUENTIAL = {
    "$dff", "$dffe", "$adff", "$adffe", "$sdff", "$sdffe", "$sdffce", "$dffsr", "$dffsre",
    "$aldff", "$aldffe", "$ff", "$dlatch", "$adlatch", "$dlatchsr", "$sr",
}
IGNORED = {
    "$scopeinfo", "$assert", "$assume", "$cover", "$live", "$fair", "$check", "$print",
    "$meminit", "$meminit_v2", "$memwr", "$memwr_v2", "$initstate", "$anyconst", "$anyseq",
    "$allconst", "$allseq", "$equiv", "$specify2", "$specify3", "$specrule",
}
BITWISE = {"$and", "$or", "$xor", "$xnor", "$not", "$pos", "$buf", "$_BUF_", "$_NOT_"}
UNITS = ["drn_fe", "drn_snap", "drn_acq", "drn_corr", "drn_trk", "drn_fsync", "drn_ldpc",
         "drn_msg", "drn_time", "drn_host"]


class Fail(Exception):
    pass


def param_int(value):
    return int(value, 2) if isinstance(value, str) else int(value)


def param_bits(value, width):
    text = value if isinstance(value, str) else format(int(value), "b")
    return text.rjust(width, "0")


def base_name(module):
    # slang gives every instance a module of its own, named after the source module
    name = module.lstrip("\\")
    name = re.sub(r"\$.*", "", name)
    return name


class Analyzer:
    def __init__(self, design):
        self.modules = design["modules"]
        self.summaries = {}
        self.inputs_of = {}

    def summary(self, name):
        """Per output port bit, a bitset over the module's input port bits."""
        if name in self.summaries:
            return self.summaries[name]
        if name not in self.modules:
            raise Fail(f"module {name} has no body in the netlist")
        module = self.modules[name]
        if module.get("attributes", {}).get("blackbox"):
            raise Fail(f"module {name} is a black box")

        inputs = []
        input_index = {}
        for port, info in module["ports"].items():
            if info["direction"] == "input":
                for offset, bit in enumerate(info["bits"]):
                    if isinstance(bit, int):
                        input_index.setdefault(bit, []).append(len(inputs))
                    inputs.append((port, offset))

        # predecessors of each net bit; negative ids are shared nodes of all-to-all cells
        preds = {}
        next_virtual = [-1]

        def add(target, sources):
            if not isinstance(target, int):
                return
            preds.setdefault(target, []).extend(s for s in sources if isinstance(s, int))

        def virtual(sources):
            node = next_virtual[0]
            next_virtual[0] -= 1
            preds[node] = [s for s in sources if isinstance(s, int)]
            return node

        for cell_name, cell in module["cells"].items():
            kind = cell["type"]
            conn = cell["connections"]
            params = cell.get("parameters", {})
            if kind in SEQUENTIAL or kind in IGNORED:
                continue
            if not kind.startswith("$"):
                sub = self.summary(kind)
                directions = self.modules[kind]["ports"]
                sub_inputs = []
                for port, info in directions.items():
                    if info["direction"] == "input":
                        bits = conn.get(port, ["x"] * len(info["bits"]))
                        sub_inputs.extend(bits)
                for port, info in directions.items():
                    if info["direction"] != "output" or port not in conn:
                        continue
                    for offset, bit in enumerate(conn[port]):
                        deps = sub.get((port, offset), 0)
                        sources = []
                        index = 0
                        while deps:
                            if deps & 1:
                                sources.append(sub_inputs[index])
                            deps >>= 1
                            index += 1
                        add(bit, sources)
                continue
            if kind in ("$mem", "$mem_v2"):
                ports = param_int(params.get("RD_PORTS", 0))
                width = param_int(params["WIDTH"])
                abits = param_int(params["ABITS"])
                clk_enable = param_bits(params.get("RD_CLK_ENABLE", 0), ports)
                for port in range(ports):
                    if clk_enable[len(clk_enable) - 1 - port] == "1":
                        continue
                    address = conn["RD_ADDR"][port * abits:(port + 1) * abits]
                    node = virtual(address)
                    for bit in conn["RD_DATA"][port * width:(port + 1) * width]:
                        add(bit, [node])
                continue
            if kind in ("$memrd", "$memrd_v2"):
                enable = params.get("CLK_ENABLE", "0")
                if str(enable).strip("0") != "":
                    continue
                node = virtual(conn["ADDR"])
                for bit in conn["DATA"]:
                    add(bit, [node])
                continue
            directions = cell.get("port_directions")
            if directions is None:
                raise Fail(f"cell {cell_name} ({kind}) in {name} has no port directions")
            outs = [p for p, d in directions.items() if d == "output"]
            ins = [p for p, d in directions.items() if d == "input"]
            if kind in BITWISE:
                signed_a = str(params.get("A_SIGNED", "0")).strip("0") != ""
                signed_b = str(params.get("B_SIGNED", "0")).strip("0") != ""
                y = conn[outs[0]]
                for i, bit in enumerate(y):
                    sources = []
                    for port, signed in (("A", signed_a), ("B", signed_b)):
                        if port not in conn:
                            continue
                        word = conn[port]
                        if i < len(word):
                            sources.append(word[i])
                        elif signed and word:
                            sources.append(word[-1])
                    add(bit, sources)
                continue
            if kind in ("$mux", "$_MUX_"):
                select = virtual(conn["S"])
                for i, bit in enumerate(conn["Y"]):
                    add(bit, [conn["A"][i], conn["B"][i], select])
                continue
            if kind == "$bwmux":
                for i, bit in enumerate(conn["Y"]):
                    add(bit, [conn["A"][i], conn["B"][i], conn["S"][i]])
                continue
            if kind == "$pmux":
                select = virtual(conn["S"])
                width = len(conn["Y"])
                cases = len(conn["B"]) // width if width else 0
                for i, bit in enumerate(conn["Y"]):
                    add(bit, [conn["A"][i], select] + [conn["B"][k * width + i] for k in range(cases)])
                continue
            # any other word-level cell: every output bit on every input bit
            sources = []
            for port in ins:
                sources.extend(conn.get(port, []))
            node = virtual(sources)
            for port in outs:
                for bit in conn.get(port, []):
                    add(bit, [node])

        # input-port dependence of each net bit, in topological order
        deps = {}

        def resolve(start):
            stack = [(start, False)]
            on_stack = set()
            while stack:
                node, expanded = stack.pop()
                if node in deps:
                    continue
                if expanded:
                    value = 0
                    for index in input_index.get(node, []):
                        value |= 1 << index
                    for source in preds.get(node, []):
                        value |= deps[source]
                    deps[node] = value
                    on_stack.discard(node)
                    continue
                if node in on_stack:
                    raise Fail(f"combinational loop through net bit {node} in {name}")
                on_stack.add(node)
                stack.append((node, True))
                for source in preds.get(node, []):
                    if source not in deps:
                        if source in on_stack:
                            raise Fail(f"combinational loop through net bit {source} in {name}")
                        stack.append((source, False))

        result = {}
        for port, info in module["ports"].items():
            if info["direction"] != "output":
                continue
            for offset, bit in enumerate(info["bits"]):
                if not isinstance(bit, int):
                    continue
                resolve(bit)
                if deps[bit]:
                    result[(port, offset)] = deps[bit]
        self.summaries[name] = result
        self.inputs_of[name] = inputs
        return result


def ranges(offsets):
    offsets = sorted(offsets)
    parts = []
    start = prev = offsets[0]
    for value in offsets[1:] + [None]:
        if value is not None and value == prev + 1:
            prev = value
            continue
        parts.append(f"{start}" if start == prev else f"{prev}:{start}")
        if value is not None:
            start = prev = value
    return ",".join(reversed(parts))


def main():
    if len(sys.argv) not in (3, 4):
        print("usage: boundary_paths.py <netlist.json> <top> [listed paths]")
        return 2
    path, top = sys.argv[1], sys.argv[2]
    expected_path = sys.argv[3] if len(sys.argv) == 4 else None
    try:
        with open(path) as handle:
            design = json.load(handle)
        analyzer = Analyzer(design)
        modules = design["modules"]
        # the shipped tops hold drn_top as u_top
        top_module = next((m for m in modules if base_name(m) == top), None)
        if top_module is None:
            raise Fail(f"no module {top} in the netlist")
        core = top_module
        if base_name(top_module) != "drn_top":
            inner = [c["type"] for c in modules[top_module]["cells"].values() if base_name(c["type"]) == "drn_top"]
            if len(inner) != 1:
                raise Fail(f"{top} does not hold exactly one drn_top")
            core = inner[0]
        found = {}
        for cell_name, cell in sorted(modules[core]["cells"].items()):
            unit = base_name(cell["type"])
            if unit not in UNITS:
                continue
            found.setdefault(unit, []).append((cell_name, cell["type"]))
        missing = [unit for unit in UNITS if unit not in found]
        if missing:
            raise Fail("no instance of " + ", ".join(missing))
        total = 0
        keys = []
        print(f"combinational paths from unit inputs to unit outputs, {top}")
        for unit in UNITS:
            for cell_name, kind in found[unit]:
                summary = analyzer.summary(kind)
                inputs = analyzer.inputs_of[kind]
                by_output = {}
                for (port, offset), deps in summary.items():
                    by_output.setdefault(port, {"bits": [], "inputs": {}})
                    by_output[port]["bits"].append(offset)
                    index = 0
                    while deps:
                        if deps & 1:
                            in_port, in_offset = inputs[index]
                            by_output[port]["inputs"].setdefault(in_port, set()).add(in_offset)
                        deps >>= 1
                        index += 1
                instance = cell_name.lstrip("\\")
                print(f"unit {instance} ({unit}): {len(by_output)} output ports with paths")
                for port in sorted(by_output):
                    entry = by_output[port]
                    sources = "; ".join(f"{p}[{ranges(list(b))}]" for p, b in sorted(entry["inputs"].items()))
                    print(f"  {port}[{ranges(entry['bits'])}] <- {sources}")
                    keys.append(f"{top} {instance} {port}")
                    total += 1
        print(f"boundary paths: {total}")
        if expected_path:
            with open(expected_path) as handle:
                listed = {line.strip() for line in handle
                          if line.strip() and not line.startswith("#") and line.split()[0] == top}
            unlisted = sorted(set(keys) - listed)
            gone = sorted(listed - set(keys))
            for key in unlisted:
                print(f"FAIL boundary path not listed: {key}")
            for key in gone:
                print(f"FAIL listed boundary path not found: {key}")
            if unlisted or gone:
                return 1
            print(f"every boundary path of {top} is listed")
    except Fail as error:
        print(f"FAIL boundary paths: {error}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
