#!/usr/bin/env python3
# =============================================================================
# equiv_ports.py
# Port bits that a routed netlist leaves open
# =============================================================================
#
# equiv_ports.py observe MODULE_FILE GOLDEN_TOP OUT
#   Writes the wrappers OUT.golden.v (golden_observed) and OUT.candidate.v
#   (candidate_observed), which pass on every input and those output bits
#   that the candidate module drives. Prints the number of bits left out.
# equiv_ports.py restore ROUTED_TOP SYNTH_TOP UNITS_FILE OUT
#   Writes the routed top with each unit output bit that the layout left
#   open joined again to the net that it drove in synthesis, where that net
#   has no other driver in the routed top. Prints the joins.
#
# The layout leaves a unit's output bit open, and undriven inside the unit,
# where nothing outside reads it, and an input bit undriven where nothing
# inside reads it. Both are unseen at the block's pins.

import re
import sys

PORT = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?([^;]+);")
INSTANCE = re.compile(r"^\s*(\\\S+|\w+)\s+(\\\S+|[\w$]+)\s*\($")


def declarations(text):
    """Ports of a module in order: name, direction, msb, lsb (None if scalar)."""
    ports = []
    for line in text.splitlines():
        match = PORT.match(line)
        if not match:
            continue
        direction, msb, lsb, names = match.groups()
        for name in names.split(","):
            name = name.strip()
            if name:
                ports.append((name, direction, None if msb is None else int(msb),
                              None if lsb is None else int(lsb)))
    return ports


def bits(msb, lsb):
    if msb is None:
        return [None]
    step = -1 if msb >= lsb else 1
    return list(range(msb, lsb + step, step))


def reference(name, bit):
    return name if bit is None else f"{name}[{bit}]"


def body(text):
    """The module text without its header and port declarations."""
    text = text[text.index(");") + 2:]
    return "\n".join(line for line in text.splitlines() if not PORT.match(line))


def observe(module_file, golden_top, out):
    text = open(module_file).read()
    header = re.search(r"^module\s+(\S+)\s*\(", text, re.M)
    if not header:
        raise SystemExit(f"equiv_ports: no module in {module_file}")
    candidate_top = header.group(1)
    ports = declarations(text)
    inside = body(text)

    def driven(name, bit):
        if bit is None:
            return re.search(rf"\(\s*{re.escape(name)}\s*\)|[{{,]\s*{re.escape(name)}\s*[,}}]",
                             inside) is not None
        return re.search(rf"{re.escape(name)}\[{bit}\]", inside) is not None

    left_out = 0
    for role, top in (("golden", golden_top), ("candidate", candidate_top)):
        lines = []
        names = []
        decls = []
        wires = []
        connections = []
        assigns = []
        for name, direction, msb, lsb in ports:
            width = "" if msb is None else f"[{msb}:{lsb}] "
            if direction == "input":
                names.append(name)
                decls.append(f"  input {width}{name};")
                connections.append(f"    .{name}({name})")
                continue
            local = f"{name}__full"
            wires.append(f"  wire {width}{local};")
            connections.append(f"    .{name}({local})")
            for bit in bits(msb, lsb):
                if not driven(name, bit):
                    if role == "golden":
                        left_out += 1
                    continue
                port = name if bit is None else f"{name}__{bit}"
                names.append(port)
                decls.append(f"  output {port};")
                assigns.append(f"  assign {port} = {reference(local, bit)};")
        lines.append(f"module {role}_observed({', '.join(names)});")
        lines.extend(decls)
        lines.extend(wires)
        lines.append(f"  {top} u_unit (")
        lines.append(",\n".join(connections))
        lines.append("  );")
        lines.extend(assigns)
        lines.append("endmodule")
        lines.append("")
        with open(f"{out}.{role}.v", "w") as handle:
            handle.write("\n".join(lines))
    print(left_out)


def connections(text, units):
    """(instance, port, bit) of unit instances and the net on each bit."""
    found = {}
    lines = text.splitlines()
    index = 0
    while index < len(lines):
        match = INSTANCE.match(lines[index])
        if not match or match.group(1).lstrip("\\") not in units:
            index += 1
            continue
        module, instance = match.group(1).lstrip("\\"), match.group(2)
        block = []
        index += 1
        while index < len(lines) and not lines[index].strip().startswith(");"):
            block.append(lines[index])
            index += 1
        joined = " ".join(block)
        for port, nets in re.findall(r"\.(\w+)\(\s*(\{[^}]*\}|[^()]*)\s*\)", joined):
            nets = nets.strip()
            if nets.startswith("{"):
                items = [item.strip() for item in nets[1:-1].split(",")]
            else:
                items = [nets]
            width = len(items)
            for position, net in enumerate(items):
                found[(instance, port, width - 1 - position)] = (module, net)
    return found


def restore(routed_top, synth_top, units_file, out):
    units = {}
    for name in open(units_file).read().split():
        units[name] = True
    routed = open(routed_top).read()
    synth = open(synth_top).read()

    # A copy of a unit is instantiated as its unit in the wiring candidate
    routed_links = connections(routed, units)
    synth_links = connections(synth, units)
    ports = {}
    for name in units:
        match = re.search(rf"^module {re.escape(name)}\b.*?^endmodule", synth, re.M | re.S)
        if match:
            ports[name] = {port: direction for port, direction, _, _ in declarations(match.group(0))}

    def drivers(text, net):
        count = 0
        for (instance, port, bit), (module, other) in routed_links.items():
            if other == net and ports.get(module, {}).get(port) == "output":
                count += 1
        if re.search(rf"\.(Y|Q|QN|CON|SN|H|L)\(\s*{re.escape(net)}\s*\)", text):
            count += 1
        if re.search(rf"^\s*assign\s+{re.escape(net)}\s*=", text, re.M):
            count += 1
        return count

    joins = []
    for key, (module, net) in routed_links.items():
        if not net.startswith("_NC"):
            continue
        if ports.get(module, {}).get(key[1]) != "output" or key not in synth_links:
            continue
        _, synth_net = synth_links[key]
        if synth_net.startswith("_NC") or not re.search(rf"[\s{{,(]{re.escape(synth_net)}[\s,}})]", routed):
            continue
        if drivers(routed, synth_net) != 0:
            continue
        joins.append((key, net, synth_net))

    for (instance, port, bit), net, synth_net in joins:
        routed = re.sub(rf"(?<![\w$]){re.escape(net)}(?![\w$])", synth_net, routed, count=1)
        print(f"{instance} {port}[{bit}] joined to {synth_net}")
    with open(out, "w") as handle:
        handle.write(routed)


def main():
    if len(sys.argv) == 5 and sys.argv[1] == "observe":
        observe(sys.argv[2], sys.argv[3], sys.argv[4])
        return 0
    if len(sys.argv) == 6 and sys.argv[1] == "restore":
        restore(sys.argv[2], sys.argv[3], sys.argv[4], sys.argv[5])
        return 0
    print("usage: equiv_ports.py observe MODULE_FILE GOLDEN_TOP OUT\n"
          "       equiv_ports.py restore ROUTED_TOP SYNTH_TOP UNITS_FILE OUT", file=sys.stderr)
    return 2


if __name__ == "__main__":
    sys.exit(main())
