#!/usr/bin/env python3
# =============================================================================
# equiv_ports.py
# Port bits that a routed netlist leaves open
# =============================================================================
#
# equiv_ports.py observe MODULE_FILE GOLDEN_TOP OUT [NETLIST]
#   Writes the wrappers OUT.golden.v (golden_observed) and OUT.candidate.v
#   (candidate_observed), which pass on every input and those output bits
#   that the candidate module drives and, with NETLIST, that an instance of
#   it joins to a net. Prints the number of bits left out.
# equiv_ports.py restore NETLIST ROUTED_TOP SYNTH_TOP UNITS_FILE OUT
#   Writes the routed top with each unit output bit that the layout left
#   open joined again to the net that it drove in synthesis, where that net
#   has no driver left and every reader is a unit input bit on which the
#   unit's module (in NETLIST) has no load, and each unit input bit left on
#   such a net joined to the net that its driver of synthesis now drives.
#   Prints the joins.
#
# The layout leaves a unit's output bit open where nothing outside reads it,
# and then may leave it undriven or drive it with other logic, and leaves an
# input bit undriven where nothing inside reads it. These are unseen at the
# block's pins.

import re
import sys

PORT = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?([^;]+);")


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


def observe(module_file, golden_top, out, netlist=None):
    text = open(module_file).read()
    header = re.search(r"^module\s+(\S+)\s*\(", text, re.M)
    if not header:
        raise SystemExit(f"equiv_ports: no module in {module_file}")
    candidate_top = header.group(1)
    ports = declarations(text)
    inside = body(text)

    # Bits that no instance of the module joins to a net outside
    unjoined = set()
    if netlist is not None:
        links = {}
        for name, module_text in modules_of(open(netlist).read()).items():
            for (instance, port, bit), (module, net) in connections(
                    module_text, {candidate_top}).items():
                links.setdefault((port, bit), []).append(net)
        if not links:
            raise SystemExit(f"equiv_ports: no instance of {candidate_top} in {netlist}")
        for name, direction, msb, lsb in ports:
            if direction != "output":
                continue
            for bit in bits(msb, lsb):
                nets = links.get((name, 0 if bit is None else bit - min(msb, lsb)), [])
                if nets and all(net.startswith("_NC") for net in nets):
                    unjoined.add((name, bit))

    def driven(name, bit):
        if (name, bit) in unjoined:
            return False
        if bit is None:
            return re.search(rf"\(\s*{re.escape(name)}\s*\)|[{{,]\s*{re.escape(name)}\s*[,}}]",
                             inside) is not None
        return re.search(rf"{re.escape(name)}\[{bit}\]", inside) is not None

    # An output bit that the unit does not drive may be left out only where
    # every instance leaves it open; one that reaches a net outside would
    # otherwise go uncompared.
    if netlist is not None:
        for name, direction, msb, lsb in ports:
            if direction != "output":
                continue
            for bit in bits(msb, lsb):
                if (name, bit) in unjoined or driven(name, bit):
                    continue
                index = 0 if bit is None else bit - min(msb, lsb)
                joined = [net for net in links.get((name, index), []) if not net.startswith("_NC")]
                if joined:
                    label = name if bit is None else f"{name}[{bit}]"
                    raise SystemExit(f"equiv_ports: {candidate_top} leaves output {label} "
                                     f"undriven, but it is joined to {joined[0]}")

    left_out = 0
    for role, top in (("golden", golden_top), ("candidate", candidate_top)):
        lines = []
        names = []
        decls = []
        wires = []
        pins = []
        assigns = []
        for name, direction, msb, lsb in ports:
            width = "" if msb is None else f"[{msb}:{lsb}] "
            if direction == "input":
                names.append(name)
                decls.append(f"  input {width}{name};")
                pins.append(f"    .{name}({name})")
                continue
            local = f"{name}__full"
            wires.append(f"  wire {width}{local};")
            pins.append(f"    .{name}({local})")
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
        lines.append(",\n".join(pins))
        lines.append("  );")
        lines.extend(assigns)
        lines.append("endmodule")
        lines.append("")
        with open(f"{out}.{role}.v", "w") as handle:
            handle.write("\n".join(lines))
    print(left_out)


STATEMENT = re.compile(r"^\s*(\\\S+|\w+)\s+(\\\S+|[\w$]+)\s*\((.*?)\);[ \t]*$", re.M | re.S)


def connections(text, units):
    """(instance, port, bit) of unit instances and the net on each bit."""
    found = {}
    for match in STATEMENT.finditer(text):
        module = match.group(1).lstrip("\\")
        if module not in units:
            continue
        instance = match.group(2)
        for port, nets in re.findall(r"\.(\w+)\(\s*(\{[^}]*\}|[^()]*?)\s*\)", match.group(3)):
            nets = nets.strip()
            if nets.startswith("{"):
                items = [item.strip() for item in nets[1:-1].split(",")]
            else:
                items = [nets]
            width = len(items)
            for position, net in enumerate(items):
                found[(instance, port, width - 1 - position)] = (module, net)
    return found


def modules_of(text):
    """Text of each module of a netlist, by name."""
    found = {}
    for match in re.finditer(r"^module\s+(\S+)\s*\(.*?^endmodule", text, re.M | re.S):
        found[match.group(1)] = match.group(0)
    return found


def unit_name(module, units):
    best = ""
    for unit in units:
        if (module == unit or module.startswith(unit + "_")) and len(unit) > len(best):
            best = unit
    return best


def restore(netlist, routed_top, synth_top, units_file, out):
    units = open(units_file).read().split()
    routed = open(routed_top).read()
    synth = open(synth_top).read()
    modules = modules_of(open(netlist).read())

    # Instances of the wiring candidate stand for copies named in the netlist
    top_name = re.search(r"^module\s+(\S+)", routed, re.M).group(1)
    copies = connections(modules[top_name], set(modules))
    routed_links = connections(routed, set(units))
    synth_links = connections(synth, set(units))
    ports = {}
    for name, text in modules.items():
        ports[name] = {port: direction for port, direction, _, _ in declarations(text)}
    instance_module = {instance: module for (instance, _, _), (module, _) in copies.items()}

    def read_inside(instance, port, bit):
        module = instance_module.get(instance)
        if module is None:
            return True
        inside = body(modules[module])
        if bit == 0 and re.search(rf"\b{re.escape(port)}\b(?!\[)", inside):
            return True
        return re.search(rf"\b{re.escape(port)}\[{bit}\]", inside) is not None

    def safe(net):
        """No driver of net is left, and no reader has a load on it."""
        for (instance, port, bit), (module, other) in routed_links.items():
            if other != net:
                continue
            direction = ports.get(unit_name(module, units), {}).get(port)
            if direction == "output" or read_inside(instance, port, bit):
                return False
        # Cells of the top itself
        for match in re.finditer(r"^\s*(\w+)\s+(\\\S+|[\w$]+)\s*\((.*?)\);", routed, re.M | re.S):
            if unit_name(match.group(1), units):
                continue
            if re.search(rf"\(\s*{re.escape(net)}\s*\)", match.group(3)):
                return False
        if re.search(rf"^\s*assign\s+.*\b{re.escape(net)}\b", routed, re.M):
            return False
        return True

    joins = []
    for key, (module, net) in routed_links.items():
        if not net.startswith("_NC"):
            continue
        if ports.get(unit_name(module, units), {}).get(key[1]) != "output":
            continue
        if key not in synth_links:
            continue
        _, synth_net = synth_links[key]
        if synth_net.startswith("_NC"):
            continue
        if not re.search(rf"[\s{{,(]{re.escape(synth_net)}[\s,}})]", routed):
            continue
        if safe(synth_net):
            joins.append((key, net, synth_net))

    # Output ports that the layout left out of an instance altogether
    missing = {}
    present = {(instance, port) for instance, port, _ in routed_links}
    for (instance, port, bit), (module, net) in synth_links.items():
        if (instance, port) in present:
            continue
        if ports.get(unit_name(module, units), {}).get(port) != "output":
            continue
        missing.setdefault((instance, port), {})[bit] = net

    for (instance, port, bit), net, synth_net in joins:
        routed = re.sub(rf"^\s*wire\s+{re.escape(net)}\s*;[ \t]*\n", "", routed, flags=re.M)
        routed = re.sub(rf"(?<![\w$]){re.escape(net)}(?![\w$])", synth_net, routed)
        print(f"{instance} {port}[{bit}] joined to {synth_net}")

    # Unit input bits left on a net that nothing drives any more, where no
    # reader has a load, joined to the net that their driver of synthesis
    # drives now
    routed_links = connections(routed, set(units))
    header = re.search(r"^module\s+\S+\s*\((.*?)\);", routed, re.M | re.S)
    top_ports = set(re.findall(r"[\w$]+", header.group(1))) if header else set()
    synth_drivers = {}
    for key, (module, net) in synth_links.items():
        if ports.get(unit_name(module, units), {}).get(key[1]) == "output":
            synth_drivers[net] = key
    moved = {}
    for key, (module, net) in routed_links.items():
        if ports.get(unit_name(module, units), {}).get(key[1]) != "input":
            continue
        if net in top_ports or net in moved or key not in synth_links:
            continue
        driver = synth_drivers.get(synth_links[key][1])
        if driver is None or driver not in routed_links:
            continue
        new_net = routed_links[driver][1]
        if new_net == net or new_net.startswith("_NC"):
            continue
        if safe(net):
            moved[net] = (key, driver, new_net)
    for net, ((instance, port, bit), driver, new_net) in sorted(moved.items()):
        routed = re.sub(rf"^\s*wire\s+{re.escape(net)}\s*;[ \t]*\n", "", routed, flags=re.M)
        routed = re.sub(rf"(?<![\w$]){re.escape(net)}(?![\w$])", new_net, routed)
        print(f"{instance} {port}[{bit}] joined to {new_net} of {driver[0]} {driver[1]}[{driver[2]}]")

    spare = 0
    for (instance, port), nets in sorted(missing.items()):
        items = []
        for bit in sorted(nets, reverse=True):
            synth_net = nets[bit]
            if re.search(rf"[\s{{,(]{re.escape(synth_net)}[\s,}})]", routed) and safe(synth_net):
                items.append(synth_net)
                print(f"{instance} {port}[{bit}] joined to {synth_net}")
            else:
                spare += 1
                items.append(f"_equiv_open_{spare}_")
        link = items[0] if len(items) == 1 else "{" + ", ".join(items) + "}"
        routed = re.sub(rf"^(\s*\S+\s+{re.escape(instance)}\s*\()", rf"\1.{port}({link}),\n    ",
                        routed, count=1, flags=re.M)
    if spare:
        routed = re.sub(r"^(module\s+[^;]*;)", "\\1\n" + "".join(
            f"  wire _equiv_open_{index}_;\n" for index in range(1, spare + 1)),
            routed, count=1, flags=re.S)
    with open(out, "w") as handle:
        handle.write(routed)


def main():
    if len(sys.argv) in (5, 6) and sys.argv[1] == "observe":
        observe(*sys.argv[2:])
        return 0
    if len(sys.argv) == 7 and sys.argv[1] == "restore":
        restore(*sys.argv[2:7])
        return 0
    print("usage: equiv_ports.py observe MODULE_FILE GOLDEN_TOP OUT\n"
          "       equiv_ports.py restore NETLIST ROUTED_TOP SYNTH_TOP UNITS_FILE OUT", file=sys.stderr)
    return 2


if __name__ == "__main__":
    sys.exit(main())
