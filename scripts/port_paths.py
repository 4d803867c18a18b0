#!/usr/bin/env python3
"""List the combinational paths from an input port to an output port of the units and layout blocks."""

import argparse
import json
import subprocess
import sys
from pathlib import Path

FLOPS = {"$dff", "$dffe", "$adff", "$adffe", "$aldff", "$aldffe", "$sdff", "$sdffe", "$sdffce",
         "$dffsr", "$dffsre", "$ff", "$dlatch", "$adlatch", "$dlatchsr", "$sr"}
SINKS = {"$memwr", "$memwr_v2", "$meminit", "$meminit_v2", "$print", "$check", "$assert", "$assume",
         "$cover", "$live", "$fair", "$scopeinfo"}
BITWISE = {"$not", "$pos", "$buf", "$and", "$or", "$xor", "$xnor", "$bweqx"}
PREFIX = {"$add", "$sub", "$neg", "$mul"}
WHOLE = {"$div", "$mod", "$divfloor", "$modfloor", "$pow", "$lut", "$sop", "$macc", "$macc_v2"}
REDUCE = {"$eq", "$ne", "$eqx", "$nex", "$lt", "$le", "$gt", "$ge", "$logic_and", "$logic_or",
          "$logic_not", "$reduce_and", "$reduce_or", "$reduce_xor", "$reduce_xnor", "$reduce_bool"}
SHIFTS = {"$shl", "$sshl", "$shr", "$sshr", "$shift", "$shiftx"}
SELECTS = {"$mux", "$bwmux", "$pmux", "$bmux", "$demux", "$tribuf"}
READS = {"$memrd", "$memrd_v2", "$mem_v2"}
KNOWN = FLOPS | SINKS | BITWISE | PREFIX | WHOLE | REDUCE | SHIFTS | SELECTS | READS


class CheckError(Exception):
    pass


def number(value):
    return int(value, 2) if isinstance(value, str) else int(value)


def constant(bits):
    if any(bit not in ("0", "1") for bit in bits):
        return None
    return sum(1 << index for index, bit in enumerate(bits) if bit == "1")


class Cell:
    """Input bits that each output bit of a cell depends on, without a flop between."""

    def __init__(self, name, cell, child, cut=None):
        self.name = name
        self.type = cell["type"]
        self.parameters = cell.get("parameters", {})
        self.conn = cell["connections"]
        self.child = child
        self.cut = cut
        if child is None and self.type not in KNOWN:
            raise CheckError(f"cell {name} of unknown type {self.type}")
        if self.type in ("$memwr", "$memwr_v2") and not self.param("CLK_ENABLE"):
            raise CheckError(f"cell {name} writes a memory without a clock")
        if self.type in ("$mem", "$mem_v2") and self.param("WR_PORTS") and not self.param("WR_CLK_ENABLE"):
            raise CheckError(f"cell {name} writes a memory without a clock")
        if child is not None:
            self.outputs = child.output_ports
        elif self.type in FLOPS or self.type in SINKS:
            self.outputs = set()
        else:
            self.outputs = {port for port, direction in cell.get("port_directions", {}).items()
                            if direction == "output"}

    def param(self, key):
        return number(self.parameters.get(key, "0"))

    def signed(self, port):
        return self.param(f"{port}_SIGNED") == 1

    def extended(self, port, index):
        bits = self.conn[port]
        if index < len(bits):
            return [bits[index]]
        if bits and self.signed(port):
            return [bits[-1]]
        return []

    def shift_amount(self):
        amount = constant(self.conn["B"])
        if amount is not None and self.type in ("$shift", "$shiftx") and self.signed("B"):
            width = len(self.conn["B"])
            if amount >> (width - 1):
                amount -= 1 << width
        return amount

    def depends(self, port, index):
        kind = self.type
        conn = self.conn
        y = conn.get("Y", [])

        if self.child is not None:
            return self.child.depends_of_instance(self, port, index)

        if kind in BITWISE:
            return self.extended("A", index) + (self.extended("B", index) if "B" in conn else [])
        if kind in PREFIX:
            carry = [y[index - 1]] if index else []
            return carry + self.extended("A", index) + (self.extended("B", index) if "B" in conn else [])
        if kind in REDUCE:
            return (conn["A"] + conn.get("B", [])) if index == 0 else []
        if kind in WHOLE:
            if index:
                return [conn[port][0]]
            return [bit for name, bits in conn.items() if name not in self.outputs for bit in bits]
        if kind == "$mux":
            return [conn["A"][index], conn["B"][index]] + conn["S"]
        if kind == "$bwmux":
            return [conn["A"][index], conn["B"][index], conn["S"][index]]
        if kind == "$pmux":
            width = self.param("WIDTH")
            return [conn["A"][index]] + conn["B"][index::width] + conn["S"]
        if kind == "$bmux":
            return conn["A"][index::self.param("WIDTH")] + conn["S"]
        if kind == "$demux":
            return [conn["A"][index % self.param("WIDTH")]] + conn["S"]
        if kind == "$tribuf":
            return [conn["A"][index]] + conn["EN"]
        if kind in SHIFTS:
            return self.shift_depends(index)
        if kind == "$mem_v2":
            return self.memory_depends(index)
        if self.param("CLK_ENABLE"):
            return []
        return conn["ADDR"] + conn["EN"]

    def shift_depends(self, index):
        kind = self.type
        a = self.conn["A"]
        y = self.conn["Y"]
        amount = self.shift_amount()

        # constant amounts are plain wiring
        if amount is not None:
            left = kind in ("$shl", "$sshl")
            source = index - amount if left else index + amount
            if source < 0 or (kind == "$shiftx" and source >= len(a)):
                return []
            return self.extended("A", source)

        b = self.conn["B"]
        if kind in ("$shl", "$sshl"):
            return ([y[index - 1]] if index else b) + self.extended("A", index)
        if kind in ("$shr", "$sshr") or not self.signed("B"):
            if index + 1 < len(y):
                return [y[index + 1]] + self.extended("A", index)
            return b + a[index:] + (a[-1:] if self.signed("A") else [])
        return [y[0]] if index else a + b

    def memory_depends(self, index):
        width = self.param("WIDTH")
        port = index // width
        if (self.param("RD_CLK_ENABLE") >> port) & 1:
            return []
        address_width = self.param("ABITS")
        return (self.conn["RD_ADDR"][port * address_width:(port + 1) * address_width]
                + [self.conn["RD_EN"][port]])


class Module:
    """Port-to-port dependence of one elaborated module, by input and output bit."""

    def __init__(self, name, data, design):
        self.name = name
        self.data = data
        self.inputs = []
        self.output_ports = set()
        self.outputs = {}
        for port, info in data["ports"].items():
            if info["direction"] == "input":
                self.inputs += [(port, index) for index in range(len(info["bits"]))]
            elif info["direction"] == "output":
                self.output_ports.add(port)
            else:
                raise CheckError(f"{name}: port {port} is {info['direction']}")
        self.blackbox = number(data.get("attributes", {}).get("blackbox", "0")) == 1
        self.design = design

    def analyse(self, cut=None):
        """Mask of module input bits behind every output bit. cut(cell, bit) drops a bit into an instance."""
        data = self.data
        masks = {}
        for position, (port, index) in enumerate(self.inputs):
            bit = data["ports"][port]["bits"][index]
            if isinstance(bit, int):
                masks[bit] = masks.get(bit, 0) | (1 << position)
        if self.blackbox:
            self.outputs = {port: [0] * len(data["ports"][port]["bits"]) for port in self.output_ports}
            return

        # drivers of every bit
        drivers = {}
        for cell_name, cell in data["cells"].items():
            child = None
            if not cell["type"].startswith("$"):
                child = self.design.module(cell["type"])
                unknown = set(cell["connections"]) - set(child.data["ports"])
                if unknown:
                    raise CheckError(f"{self.name}: {cell_name} connects {sorted(unknown)}, not ports of {cell['type']}")
            wrapped = Cell(cell_name, cell, child, cut)
            for port in wrapped.outputs:
                for index, bit in enumerate(cell["connections"].get(port, [])):
                    if not isinstance(bit, int):
                        continue
                    if bit in drivers or bit in masks:
                        raise CheckError(f"{self.name}: bit {bit} has more than one driver ({cell_name})")
                    drivers[bit] = (wrapped, port, index)

        for port in self.output_ports:
            self.outputs[port] = [self.mask_of(bit, masks, drivers) for bit in data["ports"][port]["bits"]]

    def mask_of(self, bit, masks, drivers):
        if not isinstance(bit, int):
            return 0
        on_path = {}
        stack = [(bit, False)]
        while stack:
            current, expanded = stack.pop()
            if current in masks:
                continue
            driver = drivers.get(current)
            if driver is None:
                masks[current] = 0
                continue
            cell, port, index = driver

            # inputs first, then the bit itself
            if not expanded:
                sources = [source for source in cell.depends(port, index) if isinstance(source, int)]
                on_path[current] = sources
                stack.append((current, True))
                for source in sources:
                    if source in on_path:
                        raise CheckError(f"{self.name}: combinational loop through {cell.name}")
                    if source not in masks:
                        stack.append((source, False))
                continue
            mask = 0
            for source in on_path.pop(current):
                mask |= masks[source]
            masks[current] = mask
        return masks[bit]

    def depends_of_instance(self, cell, port, index):
        mask = self.outputs[port][index]
        sources = []
        while mask:
            low = mask & -mask
            child_port, child_index = self.inputs[low.bit_length() - 1]
            mask ^= low
            bits = cell.conn.get(child_port)
            if bits is None or (cell.cut is not None and cell.cut(cell, bits[child_index])):
                continue
            sources.append(bits[child_index])
        return sources

    def paths(self):
        pairs = set()
        for port in self.output_ports:
            for mask in self.outputs[port]:
                while mask:
                    low = mask & -mask
                    mask ^= low
                    pairs.add((self.inputs[low.bit_length() - 1][0], port))
        return sorted(pairs)


class Design:
    def __init__(self, path, macros):
        self.data = json.loads(Path(path).read_text())["modules"]
        self.macros = macros
        self.modules = {}

    def module(self, name):
        if name in self.modules:
            module = self.modules[name]
            if module is None:
                raise CheckError(f"{name} instantiates itself")
            return module
        if name not in self.data:
            raise CheckError(f"module {name} is missing from the elaborated design")
        self.modules[name] = None
        module = Module(name, self.data[name], self)
        if module.blackbox and name not in self.macros:
            raise CheckError(f"{name} is a black box without a checked macro model")
        module.analyse()
        self.modules[name] = module
        return module

    def top(self):
        tops = [name for name, data in self.data.items()
                if number(data.get("attributes", {}).get("top", "0")) == 1]
        if len(tops) != 1:
            raise CheckError(f"elaborated design has tops {tops}")
        return tops[0]


def base_name(name):
    return name.split("$", 1)[0]


def elaborate(args, work, label, top, params, sources, blackboxes):
    json_path = work / f"{label}.json"
    log_path = work / f"{label}.log"
    json_path.unlink(missing_ok=True)
    overrides = " ".join(f"-G {key}={value}" for key, value in params)
    boxes = " ".join(f"--blackboxed-module {name}" for name in blackboxes)
    script = (f"read_slang --keep-hierarchy --top {top} {overrides} {' '.join(sources)} {boxes}; "
              f"hierarchy -check -top {top}; write_json {json_path}")
    result = subprocess.run([args.yosys, "-m", "slang", "-q", "-l", str(log_path), "-p", script],
                            stdout=subprocess.DEVNULL, stderr=subprocess.PIPE, text=True)
    if result.returncode != 0 or not json_path.exists():
        tail = "\n".join(log_path.read_text().splitlines()[-5:]) if log_path.exists() else result.stderr
        raise CheckError(f"elaboration of {label} failed, see {log_path}\n{tail}")
    return json_path


def read_blocks(path):
    blocks = []
    for number_, line in enumerate(Path(path).read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        if len(words) < 2 or len(words) % 2:
            raise CheckError(f"{path}:{number_}: expected a block, its top and parameter pairs")
        blocks.append((words[0], words[1], list(zip(words[2::2], words[3::2]))))
    if not blocks:
        raise CheckError(f"{path} lists no layout block")
    return blocks


def report(lines, module, label, paths):
    for source, sink in paths:
        lines.append(f"{module}({label}): {source} -> {sink}")


def run(args):
    work = Path(args.work)
    work.mkdir(parents=True, exist_ok=True)
    sources = ["-f", args.rtl_list] + args.macros
    macros = [Path(path).stem for path in args.macros]
    lines = []
    checked = 0

    # macro models, whose outputs must come from flops
    for path, name in zip(args.macros, macros):
        design = Design(elaborate(args, work, f"macro-{name}", name, [], [path], []), set())
        paths = design.module(design.top()).paths()
        checked += 1
        if paths:
            listed = ", ".join(f"{source} -> {sink}" for source, sink in paths)
            raise CheckError(f"macro model {name} has the paths {listed}, so its black box "
                             f"cannot be taken as registered")

    # units of the top, and the top without the raw reset into its synchronizer
    top_params = [("COHERENT", args.coherent)]
    design = Design(elaborate(args, work, "top", args.top, top_params, sources, macros), set(macros))
    top_name = design.top()
    top_data = design.data[top_name]
    for cell_name, cell in sorted(top_data["cells"].items()):
        if cell["type"].startswith("$"):
            continue
        unit = design.module(cell["type"])
        checked += 1
        report(lines, base_name(cell["type"]), f"{args.build}, {cell_name} of {args.top}", unit.paths())

    raw_reset = top_data["ports"][args.raw_reset]["bits"]

    def synchronizer_reset(cell, bit):
        return base_name(cell.type) == args.reset_sync and bit in raw_reset

    top = Module(top_name, top_data, design)
    top.analyse(cut=synchronizer_reset)
    checked += 1
    report(lines, args.top, f"{args.build}, COHERENT={args.coherent}", top.paths())

    # layout blocks, each elaborated at its own parameters
    for block, block_top, params in read_blocks(args.blocks):
        design = Design(elaborate(args, work, block, block_top, params, sources, macros), set(macros))
        top_name = design.top()
        if base_name(top_name) != block_top:
            raise CheckError(f"block {block} elaborated with top {top_name}, not {block_top}")
        module = design.module(top_name)
        checked += 1
        settings = " ".join(f"{key}={value}" for key, value in params) or "defaults"
        report(lines, block_top, f"{args.build}, {settings}", module.paths())

    for line in lines:
        print(line)
    if lines:
        print(f"port-paths {args.build}: FAIL, {len(lines)} input-to-output paths in {checked} modules")
        return 1
    print(f"port-paths {args.build}: no input-to-output path in {checked} modules")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True)
    parser.add_argument("--coherent", required=True, choices=("0", "1"))
    parser.add_argument("--top", required=True)
    parser.add_argument("--blocks", required=True, help="lines of block, top and parameter pairs")
    parser.add_argument("--rtl-list", required=True)
    parser.add_argument("--macros", nargs="+", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--yosys", default="yosys")
    parser.add_argument("--raw-reset", default="rst_n")
    parser.add_argument("--reset-sync", default="pg_reset_sync")
    args = parser.parse_args()
    try:
        return run(args)
    except (CheckError, OSError) as error:
        print(f"port-paths {args.build}: FAIL, {error}", file=sys.stderr)
        return 2


if __name__ == "__main__":
    sys.exit(main())
