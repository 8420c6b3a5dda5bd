# ============================================================================
# reset_check.py
# Reset nets that reach anything but reset pins
# ============================================================================

import collections
import json
import sys

# Asynchronous reset and set pins of the coarse Yosys flops and latches
RESET_PINS = {
    "$adff":    ("ARST",),
    "$adffe":   ("ARST",),
    "$adlatch": ("ARST",),
    "$dffsr":   ("SET", "CLR"),
    "$dffsre":  ("SET", "CLR"),
    "$aldff":   ("ALOAD", "AD"),
    "$aldffe":  ("ALOAD", "AD"),
}

STATE_PREFIXES = ("$dff", "$sdff", "$mem", "$dlatch")


def outputs(cell):
    return [bit for port, direction in cell["port_directions"].items()
            if direction == "output" for bit in cell["connections"][port]
            if isinstance(bit, int)]


def inputs(cell):
    return [(port, bit) for port, direction in cell["port_directions"].items()
            if direction == "input" for bit in cell["connections"][port]
            if isinstance(bit, int)]


def reset_tree(cells):
    """Bits on reset pins, and the gates that only combine such bits, such as
    the AND of two reset inputs."""
    bits = set()
    for cell in cells.values():
        for port in RESET_PINS.get(cell["type"], ()):
            bits.update(bit for bit in cell["connections"][port] if isinstance(bit, int))
    gates = set()
    grown = True
    while grown:
        grown = False
        for name, cell in cells.items():
            if name in gates or cell["type"] in RESET_PINS \
                    or cell["type"].startswith(STATE_PREFIXES):
                continue
            driven = outputs(cell)
            if driven and all(bit in bits for bit in driven):
                gates.add(name)
                bits.update(bit for _, bit in inputs(cell))
                grown = True
    return bits, gates


def main(json_path):
    try:
        design = json.load(open(json_path))
    except (OSError, ValueError) as error:
        print(f"reset check: cannot read {json_path}: {error}")
        return 1
    tops = [module for module in design["modules"].values()
            if module.get("attributes", {}).get("top")]
    if len(tops) != 1:
        print(f"reset check: {json_path} holds {len(tops)} top modules, expected one")
        return 1
    top = tops[0]
    cells = top["cells"]
    names = collections.defaultdict(list)
    for name, net in top["netnames"].items():
        for bit in net["bits"]:
            names[bit].append(name)

    bits, gates = reset_tree(cells)
    if not bits:
        print(f"reset check: no reset pin found in {json_path}")
        return 1

    uses = collections.defaultdict(collections.Counter)
    for name, cell in cells.items():
        if name in gates:
            continue
        pins = RESET_PINS.get(cell["type"], ())
        for port, bit in inputs(cell):
            if port not in pins and bit in bits:
                uses[min(names[bit], key=len, default=str(bit))][f"{cell['type']}.{port}"] += 1
    for name, port in top["ports"].items():
        if port["direction"] == "output":
            for bit in port["bits"]:
                if bit in bits:
                    uses[min(names[bit], key=len, default=str(bit))][f"output {name}"] += 1

    for net, sinks in sorted(uses.items()):
        listed = ", ".join(f"{count} {pin}" for pin, count in sorted(sinks.items()))
        print(f"reset check: {net} reaches data pins: {listed}")
    print(f"reset check: {json_path}: {len(bits)} reset bits, {len(gates)} reset gates, "
          f"{'FAIL' if uses else 'pass'}")
    return 1 if uses else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
