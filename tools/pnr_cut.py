"""Black-box cut and stitch of unit netlists for layout."""

import re

TOKEN = re.compile(r"\\\S+|[A-Za-z_][\w$]*|\d*'s?[bhdoBHDO][0-9a-fA-FxXzZ_?]+|\d+|\S")
CONSTANT = re.compile(r"(\d*)'s?([bhdoBHDO])([0-9a-fA-FxXzZ_?]+)$")


class CutError(Exception):
    pass


def tokenize(text):
    """Return (token, start, end) for each token, with comments left out."""
    text = re.sub(r"/\*.*?\*/", lambda m: " " * len(m.group(0)), text, flags=re.S)
    text = re.sub(r"//[^\n]*", lambda m: " " * len(m.group(0)), text)
    return [(m.group(0), m.start(), m.end()) for m in TOKEN.finditer(text)]


def statements(text):
    """Split a one-module netlist into its statements, each a token list with its text span."""
    tokens = tokenize(text)
    result = []
    current = []
    for token in tokens:
        if token[0] == "endmodule":
            if current:
                raise CutError("statement without ';' before endmodule")
            result.append([token])
            continue
        current.append(token)
        if token[0] == ";":
            result.append(current)
            current = []
    if current:
        raise CutError("text after the last statement")
    modules = [s for s in result if s[0][0] == "module"]
    if len(modules) != 1:
        raise CutError(f"{len(modules)} modules in the netlist, one expected")
    return result


def clean_name(name):
    return name[1:] if name.startswith("\\") else name


def bit_name(name, index):
    """Name one bit: a bus bit as name[index], a scalar as its name."""
    return name if index is None else f"{name}[{index}]"


def constant_bits(token):
    match = CONSTANT.match(token)
    if not match:
        raise CutError(f"constant {token} is not read")
    width = int(match.group(1)) if match.group(1) else 32
    base = {"b": 2, "h": 16, "o": 8, "d": 10}[match.group(2).lower()]
    digits = match.group(3).replace("_", "").lower()
    if base == 10:
        bits = bin(int(digits))[2:]
    else:
        step = {2: 1, 8: 3, 16: 4}[base]
        bits = ""
        for digit in digits:
            if digit in "xz?":
                bits += ("x" if digit == "x" else "z") * step
            else:
                bits += bin(int(digit, base))[2:].zfill(step)
    bits = bits[-width:].rjust(width, bits[0] if bits[0] in "xz" else "0")
    return [f"1'b{bit}" for bit in bits]


class Netlist:
    """Ports, wires and instances of one flat module, with every connection split into bits, MSB first."""

    def __init__(self, text):
        self.stmts = statements(text)
        self.name = None
        self.port_order = []
        self.ports = {}
        self.wires = []
        self.instances = []
        for stmt in self.stmts:
            words = [token[0] for token in stmt]
            head = words[0]
            if head == "module":
                self.name = words[1]
                self.port_order = [w for w in words[2:] if w not in "(),;"]
            elif head in ("input", "output", "inout"):
                msb, lsb, names = self.read_declaration(words)
                for name in names:
                    self.ports[name] = (head, msb, lsb)
            elif head == "wire":
                msb, lsb, names = self.read_declaration(words)
                for name in names:
                    self.wires.append((name, msb, lsb))
            elif head == "endmodule":
                pass
            elif head == "assign":
                raise CutError("assign statements are not read")
            else:
                self.instances.append(self.read_instance(words))
        self.sizes = {name: (msb, lsb) for name, (_, msb, lsb) in self.ports.items()}
        self.sizes.update({name: (msb, lsb) for name, msb, lsb in self.wires})

    @staticmethod
    def read_declaration(words):
        position = 1
        msb = lsb = None
        if words[position] == "[":
            msb = int(words[position + 1])
            lsb = int(words[position + 3])
            position += 5
        names = [w for w in words[position:] if w not in ",;"]
        return msb, lsb, names

    def read_instance(self, words):
        cell = words[0]
        position = 1
        params = ""
        if words[position] == "#":
            depth = 0
            start = position
            while True:
                position += 1
                if words[position] == "(":
                    depth += 1
                elif words[position] == ")":
                    depth -= 1
                    if depth == 0:
                        break
            params = " ".join(words[start:position + 1])
            position += 1
        name = words[position]
        if words[position + 1] != "(":
            raise CutError(f"instance {name} has no pin list")
        pins = []
        position += 2
        while words[position] != ")":
            if words[position] == ",":
                position += 1
                continue
            if words[position] != "." or words[position + 2] != "(":
                raise CutError(f"instance {name}: pins are not connected by name")
            pin = words[position + 1]
            end = position + 3
            depth = 1
            while depth:
                if words[end] == "(":
                    depth += 1
                elif words[end] == ")":
                    depth -= 1
                end += 1
            pins.append((pin, words[position + 3:end - 1]))
            position = end
        return {"cell": cell, "params": params, "name": name, "pins": pins}

    def bits(self, expr):
        """Expand a connection expression into a list of bit names, MSB first."""
        result = []
        position = 0
        if expr and expr[0] == "{":
            if expr[-1] != "}":
                raise CutError(f"concatenation {' '.join(expr)} is not read")
            expr = expr[1:-1]
        while position < len(expr):
            word = expr[position]
            if word == ",":
                position += 1
            elif CONSTANT.match(word):
                result += constant_bits(word)
                position += 1
            elif position + 1 < len(expr) and expr[position + 1] == "[":
                if expr[position + 3] == ":":
                    high, low = int(expr[position + 2]), int(expr[position + 4])
                    step = -1 if high >= low else 1
                    result += [f"{word}[{i}]" for i in range(high, low + step, step)]
                    position += 6
                else:
                    result.append(f"{word}[{expr[position + 2]}]")
                    position += 4
            else:
                msb, lsb = self.sizes.get(word, (None, None))
                if msb is None:
                    result.append(word)
                else:
                    step = -1 if msb >= lsb else 1
                    result += [f"{word}[{i}]" for i in range(msb, lsb + step, step)]
                position += 1
        return result

    def port_bits(self):
        """Map each port bit to its direction."""
        result = {}
        for name, (direction, msb, lsb) in self.ports.items():
            if msb is None:
                result[name] = direction
            else:
                step = -1 if msb >= lsb else 1
                for index in range(msb, lsb + step, step):
                    result[f"{name}[{index}]"] = direction
        return result


def read_box_ports(text):
    """Read the box declarations of a reference's .boxes file: module -> pin -> (direction, width)."""
    boxes = {}
    current = None
    for line in text.splitlines():
        line = line.strip()
        match = re.match(r"module\s+(\S+?)\s*\(", line)
        if match:
            current = boxes.setdefault(match.group(1), {})
            continue
        match = re.match(r"(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\S+);", line)
        if match and current is not None:
            width = abs(int(match.group(2)) - int(match.group(3))) + 1 if match.group(2) else 1
            current[match.group(4)] = (match.group(1), width)
        elif line.startswith("endmodule"):
            current = None
    return boxes


def legal_name(text):
    return re.sub(r"\W+", "_", clean_name(text)).strip("_")


def cut(netlist_text, box_ports, buffer_cell):
    """Cut the black boxes out of a netlist.

    Returns the cut netlist text, the stitch plan and a summary. The plan holds the parent's port order,
    the new ports with their directions, the ports left out, and for each box instance its pins with the
    name that each pin bit joins in the routed netlist.
    """
    net = Netlist(netlist_text)
    port_bits = net.port_bits()
    boxes = [inst for inst in net.instances if inst["cell"] in box_ports]
    cells = [inst for inst in net.instances if inst["cell"] not in box_ports]
    if not boxes:
        raise CutError("no black box instance in the netlist")

    # Find the nets that own-logic cells touch, and the box pins on each net
    cell_nets = set()
    for inst in cells:
        for _, expr in inst["pins"]:
            cell_nets.update(bit for bit in net.bits(expr) if not bit.startswith("1'b"))
    box_pins = []
    box_drivers = {}
    for inst in boxes:
        ports = box_ports[inst["cell"]]
        for pin, expr in inst["pins"]:
            if pin not in ports:
                raise CutError(f"box {inst['name']} has no pin {pin} in its declaration")
            direction, width = ports[pin]
            bits = net.bits(expr)
            if expr and len(bits) != width:
                raise CutError(f"box pin {inst['name']}.{pin} has {len(bits)} bits, {width} declared")
            if direction == "inout":
                raise CutError(f"box pin {inst['name']}.{pin} is inout")
            box_pins.append((inst, pin, direction, bits))
            if direction == "output":
                for bit in bits:
                    if bit.startswith("1'b"):
                        raise CutError(f"box output {inst['name']}.{pin} is tied to a constant")
                    if bit in box_drivers or port_bits.get(bit) == "input":
                        raise CutError(f"net {bit} has more than one driver")
                    box_drivers[bit] = (inst, pin, bits)

    # Name a new port for each net between a box and the own logic
    used = set(net.ports) | set(name for name, _, _ in net.wires) | set(inst["name"] for inst in net.instances)
    renamed = {}
    new_ports = []
    feeds = []

    def new_name(inst, pin, bits, bit):
        base = f"{legal_name(inst['name'])}__{pin}"
        if len(bits) > 1:
            base += f"_{len(bits) - 1 - bits.index(bit)}"
        name = base
        count = 1
        while name in used:
            name = f"{base}_{count}"
            count += 1
        used.add(name)
        return name

    # Keep a port of the parent only where the own logic uses it. An input that only boxes read and an
    # output that only boxes drive are wires of the parent alone, so they are left out of the layout.
    kept = set(name for name in net.ports if any(bit in cell_nets for bit in net.bits([name])))
    port_of = {}
    for name in net.ports:
        for bit in net.bits([name]):
            port_of[bit] = name

    for bit, (inst, pin, bits) in box_drivers.items():
        if bit in port_bits and port_of[bit] in kept:
            # Carry a box output through a buffer of the own logic to a port bit that the layout keeps
            name = new_name(inst, pin, bits, bit)
            new_ports.append((name, "input"))
            feeds.append((name, bit))
            renamed[("driver", bit)] = name
        elif bit not in port_bits and bit in cell_nets:
            name = new_name(inst, pin, bits, bit)
            new_ports.append((name, "input"))
            renamed[bit] = name
    for inst, pin, direction, bits in box_pins:
        if direction != "input":
            continue
        for bit in bits:
            if bit.startswith("1'b") or bit in port_bits or bit in box_drivers or bit in renamed:
                continue
            if bit in cell_nets:
                name = new_name(inst, pin, bits, bit)
                new_ports.append((name, "output"))
                renamed[bit] = name

    # Join each box pin bit to its name in the routed netlist
    stitch_wires = {}
    plan = []
    for inst in boxes:
        pins = []
        for pin, expr in inst["pins"]:
            direction = box_ports[inst["cell"]][pin][0]
            joined = []
            for bit in net.bits(expr):
                if direction == "output" and ("driver", bit) in renamed:
                    joined.append(renamed[("driver", bit)])
                elif bit.startswith("1'b") or bit in port_bits:
                    joined.append(bit)
                elif bit in renamed:
                    joined.append(renamed[bit])
                else:
                    joined.append(stitch_wires.setdefault(bit, f"stitch_{len(stitch_wires)}"))
            pins.append((pin, joined if expr else []))
        plan.append({"cell": inst["cell"], "params": inst["params"], "name": inst["name"], "pins": pins})

    # Write the own logic with the new ports
    kept_order = [name for name in net.port_order if name in kept]
    lines = ["module " + net.name + "(" + ", ".join(kept_order + [n for n, _ in new_ports]) + ");"]
    for name in kept_order:
        direction, msb, lsb = net.ports[name]
        lines.append(f"  {direction} " + (f"[{msb}:{lsb}] " if msb is not None else "") + name + ";")
    for name, direction in new_ports:
        lines.append(f"  {direction} {name};")
    for name, msb, lsb in net.wires:
        if msb is not None:
            lines.append(f"  wire [{msb}:{lsb}] {name};")
        elif name in cell_nets and name not in renamed:
            lines.append(f"  wire {name};")

    def expression(bits):
        names = [renamed.get(bit, bit) for bit in bits]
        return names[0] if len(names) == 1 else "{ " + ", ".join(names) + " }"

    for inst in cells:
        head = inst["cell"] + (" " + inst["params"] if inst["params"] else "")
        pins = [f"    .{pin}({expression(net.bits(expr)) if expr else ''})" for pin, expr in inst["pins"]]
        lines.append(f"  {head} {inst['name']} (\n" + ",\n".join(pins) + "\n  );")
    if feeds and not buffer_cell:
        raise CutError(f"{len(feeds)} box outputs drive ports of the parent, and no buffer cell is given")
    for count, (source, target) in enumerate(feeds):
        buffer_name, buffer_in, buffer_out = buffer_cell
        lines.append(f"  {buffer_name} cut_feed_{count} (\n    .{buffer_in}({source}),\n    .{buffer_out}({target})\n  );")
    lines.append("endmodule")
    summary = {"boxes": len(boxes), "inputs": sum(1 for _, d in new_ports if d == "input"),
               "outputs": sum(1 for _, d in new_ports if d == "output"), "feeds": len(feeds),
               "box_nets": len(stitch_wires)}
    dropped = [(name,) + net.ports[name] for name in net.port_order if name not in kept]
    summary["dropped"] = len(dropped)
    summary["kept"] = len(kept)
    plan = {"order": net.port_order, "ports": new_ports, "dropped": dropped, "boxes": plan,
            "wires": sorted(stitch_wires.values())}
    return "\n".join(lines) + "\n", plan, summary


def stitch(routed_text, plan):
    """Put the boxes back into a routed netlist: the cut ports become wires that join the box pins."""
    cut_ports = {name: direction for name, direction in plan["ports"]}
    stmts = statements(routed_text)
    out = []
    seen = set()
    for stmt in stmts:
        words = [token[0] for token in stmt]
        start, end = stmt[0][1], stmt[-1][2]
        text = routed_text[start:end]
        if words[0] == "module":
            ports = [clean_name(w) for w in words[2:] if w not in "(),;"]
            dropped = [entry[0] for entry in plan["dropped"]]
            expected = [name for name in plan["order"] if name not in dropped] + list(cut_ports)
            if sorted(ports) != sorted(expected):
                raise CutError("the routed netlist's ports are not those of the cut netlist")
            out.append(f"module {words[1]} (" + ", ".join(plan["order"]) + ");")
            for name, direction, msb, lsb in plan["dropped"]:
                out.append(f"  {direction} " + (f"[{msb}:{lsb}] " if msb is not None else "") + name + ";")
        elif words[0] in ("input", "output") and "[" not in words:
            names = [clean_name(w) for w in words[1:] if w not in ",;"]
            for name in names:
                if name in cut_ports:
                    if cut_ports[name] != words[0]:
                        raise CutError(f"port {name} is {words[0]} in the routed netlist")
                    seen.add(name)
                    out.append(f"  wire {name};")
                else:
                    out.append(f"  {words[0]} {name};")
        elif words[0] == "endmodule":
            for wire in plan["wires"]:
                out.append(f"  wire {wire};")
            for box in plan["boxes"]:
                head = box["cell"] + (" " + box["params"] if box["params"] else "")
                pins = []
                for pin, bits in box["pins"]:
                    if not bits:
                        pins.append(f"    .{pin}()")
                    elif len(bits) == 1:
                        pins.append(f"    .{pin}({bits[0]})")
                    else:
                        pins.append(f"    .{pin}({{ " + ", ".join(bits) + " })")
                out.append(f"  {head} {box['name']} (\n" + ",\n".join(pins) + "\n  );")
            out.append("endmodule")
        else:
            out.append("  " + text)
    missing = sorted(set(cut_ports) - seen)
    if missing:
        raise CutError(f"{len(missing)} cut ports, such as {missing[0]}, are not ports of the routed netlist")
    return "\n".join(out) + "\n"
