#!/usr/bin/env python3
# =============================================================================
# macro_abstract.py
# Register-file abstracts with rails held off the pins
# =============================================================================
#
# macro_abstract.py CLEARANCE OUT_DIR LEF ...
# Writes each LEF to OUT_DIR with the ends of its power rails on the signal
# pin layer moved to CLEARANCE um from the pin edge where they come nearer.
# Every other line is kept.

import re
import sys
from pathlib import Path


def pin_edges(text):
    """Leftmost and rightmost x of the signal pins on each layer."""
    edges = {}
    for block in re.findall(r"\n  PIN (\S+)\n(.*?)\n  END \1", text, re.S):
        body = block[1]
        if re.search(r"USE (POWER|GROUND)", body):
            continue
        for layer, shapes in re.findall(r"LAYER (\S+) ;\n((?:\s+RECT [^\n]+\n)+)", body + "\n"):
            for rect in re.findall(r"RECT ([\d.]+) ([\d.]+) ([\d.]+) ([\d.]+)", shapes):
                left, right = float(rect[0]), float(rect[2])
                lo, hi = edges.get(layer, (left, right))
                edges[layer] = (min(lo, left), max(hi, right))
    return edges


def trim(text, clearance):
    edges = pin_edges(text)
    if not edges:
        raise SystemExit("macro_abstract: no signal pin found")
    size = re.search(r"SIZE ([\d.]+) BY", text)
    width = float(size.group(1))
    out = []
    layer = None
    power = False
    moved = 0
    rails = 0
    for line in text.splitlines(keepends=True):
        if re.match(r"\s+(PIN |OBS)", line):
            power = False
        if re.match(r"\s+USE (POWER|GROUND)", line):
            power = True
        match = re.match(r"\s+LAYER (\S+) ;", line)
        if match:
            layer = match.group(1)
        match = re.match(r"(\s+RECT )([\d.]+) ([\d.]+) ([\d.]+) ([\d.]+)( ;.*)", line, re.S)
        if power and match and layer in edges:
            left, bottom, right, top = (float(value) for value in match.group(2, 3, 4, 5))
            pins_left, pins_right = edges[layer]
            # Pins on the left edge: rails start late; on the right edge: end early
            if pins_right < width / 2:
                start = max(left, pins_right + clearance)
                end = right
            else:
                start = left
                end = min(right, pins_left - clearance)
            if (start, end) != (left, right):
                line = f"{match.group(1)}{start:.3f} {bottom:.3f} {end:.3f} {top:.3f}{match.group(6)}"
                moved += 1
            rails += 1
        out.append(line)
    return "".join(out), moved, rails


def main():
    if len(sys.argv) < 4:
        print("usage: macro_abstract.py CLEARANCE OUT_DIR LEF ...", file=sys.stderr)
        return 2
    clearance = float(sys.argv[1])
    out_dir = Path(sys.argv[2])
    out_dir.mkdir(parents=True, exist_ok=True)
    for name in sys.argv[3:]:
        source = Path(name)
        text, moved, rails = trim(source.read_text(), clearance)
        if rails == 0:
            raise SystemExit(f"macro_abstract: {source} has no power rail on a pin layer")
        target = out_dir / source.name
        if not target.is_file() or target.read_text() != text:
            target.write_text(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
