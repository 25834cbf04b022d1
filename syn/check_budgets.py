#!/usr/bin/env python3
# Hold budgets between the blocks

import argparse
import ast
import fnmatch
import operator
import re
import sys
from pathlib import Path

BLOCKS = {
    "al_uwb_tx": ("u_tx", "rtl/al_uwb_tx.sv", "syn/al_uwb_tx.sdc"),
    "al_uwb_rx": ("u_rx", "rtl/rx/al_uwb_rx.sv", "syn/al_uwb_rx.sdc"),
}
BENCH = "dv/sys/al_sys_tb.sv"
DELAY_COMMANDS = ("set_input_delay", "set_output_delay")
IGNORED_COMMANDS = ("create_clock", "set_clock_uncertainty", "set_load")
OPERATORS = {
    ast.Add: operator.add,
    ast.Sub: operator.sub,
    ast.Mult: operator.mul,
    ast.Div: operator.truediv,
    ast.USub: operator.neg,
    ast.UAdd: operator.pos,
}
FUNCTIONS = {"max": max, "min": min}


class ParseError(Exception):
    pass


def read_ports(path, module):
    text = Path(path).read_text()
    match = re.search(r"^module\s+%s\b(.*?)^\);" % module, text, re.S | re.M)
    if not match:
        raise ParseError(f"{path}: no port list of {module}")
    ports = {}
    for line in match.group(1).splitlines():
        line = line.split("//")[0].strip()
        declaration = re.match(r"(input|output)\b.*?(\w+)\s*,?$", line)
        if declaration:
            ports[declaration.group(2)] = declaration.group(1)
    if not ports:
        raise ParseError(f"{path}: no ports found in {module}")
    return ports


def read_connections(text, module, instance, ports):
    match = re.search(r"\b%s\s+%s\s*\((.*?)\);" % (module, instance), text, re.S)
    if not match:
        raise ParseError(f"{BENCH}: no instance {instance} of {module}")
    connections = {port: signal.strip() for port, signal in re.findall(r"\.(\w+)\s*\(([^()]*)\)", match.group(1))}
    if set(connections) != set(ports):
        missing = sorted(set(ports) ^ set(connections))
        raise ParseError(f"{BENCH}: {instance} connections differ from the ports of {module}: {missing}")
    return connections


def find_links(root, ports):
    text = (root / BENCH).read_text()
    drivers = {}
    loads = {}
    for block, (instance, _, _) in BLOCKS.items():
        for port, signal in read_connections(text, block, instance, ports[block]).items():
            side = drivers if ports[block][port] == "output" else loads
            side.setdefault(signal, []).append((block, port))

    # Follow plain assignments through the system's decoder
    for target, source in re.findall(r"^\s*(\w+)\s*=\s*(\w+)\s*;", text, re.M):
        if source in drivers and target in loads:
            drivers.setdefault(target, []).extend(drivers[source])

    links = {}
    for signal, load_ports in loads.items():
        sources = drivers.get(signal, [])
        if any(block != load_block for block, _ in sources for load_block, _ in load_ports):
            links[signal] = (sorted(set(sources)), sorted(set(load_ports)))
    return links


def evaluate(expression, variables, where):
    def visit(node):
        if isinstance(node, ast.Expression):
            return visit(node.body)
        if isinstance(node, ast.Constant) and isinstance(node.value, (int, float)):
            return node.value
        if isinstance(node, ast.BinOp) and type(node.op) in OPERATORS:
            return OPERATORS[type(node.op)](visit(node.left), visit(node.right))
        if isinstance(node, ast.UnaryOp) and type(node.op) in OPERATORS:
            return OPERATORS[type(node.op)](visit(node.operand))
        if isinstance(node, ast.Call) and getattr(node.func, "id", "") in FUNCTIONS and not node.keywords:
            return FUNCTIONS[node.func.id](*[visit(argument) for argument in node.args])
        raise ParseError(f"{where}: cannot evaluate '{expression}'")

    def substitute(match):
        value = variables.get(match.group(1))
        if not isinstance(value, (int, float)):
            raise ParseError(f"{where}: ${match.group(1)} is not a number")
        return repr(value)

    text = re.sub(r"\$(\w+)", substitute, expression)
    try:
        return visit(ast.parse(text, mode="eval"))
    except SyntaxError as error:
        raise ParseError(f"{where}: cannot evaluate '{expression}'") from error


def port_set(words, ports, clocks, where):
    command, arguments = words[0], words[1:]
    if command == "all_inputs" and arguments in ([], ["-no_clocks"]):
        skip = clocks if arguments else set()
        return {port for port, direction in ports.items() if direction == "input" and port not in skip}
    if command == "all_outputs" and not arguments:
        return {port for port, direction in ports.items() if direction == "output"}
    if command == "get_ports" and arguments:
        selected = set()
        for pattern in " ".join(arguments).split():
            matched = fnmatch.filter(ports, pattern)
            if not matched:
                raise ParseError(f"{where}: get_ports {pattern} matches no port")
            selected.update(matched)
        return selected
    raise ParseError(f"{where}: cannot read [{' '.join(words)}]")


def value_of(word, variables, ports, clocks, where):
    if re.fullmatch(r"-?\d+(\.\d+)?", word):
        return float(word)
    if re.fullmatch(r"\$\w+", word):
        if word[1:] not in variables:
            raise ParseError(f"{where}: {word} is not set")
        return variables[word[1:]]
    bracket = re.fullmatch(r"\[(.*)\]", word, re.S)
    if bracket:
        inner = [part.strip("{}") for part in re.findall(r"\{[^}]*\}|\S+", bracket.group(1))]
        if inner and inner[0] == "expr" and len(inner) == 2:
            return evaluate(inner[1], variables, where)
        return port_set(inner, ports, clocks, where)
    raise ParseError(f"{where}: cannot read '{word}'")


def split_words(line, where):
    words = [match.group(0) for match in re.finditer(r"\[[^\]]*\]|\{[^}]*\}|\S+", line)]
    if any(word.count("[") != word.count("]") for word in words):
        raise ParseError(f"{where}: nested or open bracket")
    return words


def read_sdc(path, ports):
    variables = {}
    clocks = set()
    delays = {}
    lines = Path(path).read_text().replace("\\\n", " ").splitlines()
    for number, line in enumerate(lines, 1):
        where = f"{path}:{number}"
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        words = split_words(line, where)
        command = words[0]

        if command == "set" and len(words) == 3:
            variables[words[1]] = value_of(words[2], variables, ports, clocks, where)
        elif command == "create_clock":
            clocks.update(value_of(words[-1], variables, ports, clocks, where))
        elif command in IGNORED_COMMANDS:
            continue
        elif command in DELAY_COMMANDS:
            kinds = []
            values = []
            position = 1
            while position < len(words):
                word = words[position]
                if word == "-clock":
                    position += 1
                elif word in ("-min", "-max"):
                    kinds.append(word[1:])
                elif word.startswith("-") and not re.fullmatch(r"-\d.*", word):
                    raise ParseError(f"{where}: option {word} is not understood")
                else:
                    values.append(value_of(word, variables, ports, clocks, where))
                position += 1
            if len(values) != 2 or not isinstance(values[0], (int, float)) or not isinstance(values[1], set):
                raise ParseError(f"{where}: expected a delay and a port set")
            direction = "input" if command == "set_input_delay" else "output"
            for kind in kinds or ["min", "max"]:
                for port in values[1]:
                    delays[(direction, kind, port)] = (values[0], number)
        else:
            raise ParseError(f"{where}: command {command} is not understood")
    return delays


def main():
    parser = argparse.ArgumentParser(description="Compare the hold budgets of the nets between the blocks")
    parser.add_argument("--root", default=".", help="repository root")
    parser.add_argument("--tx-sdc", help="transmitter constraints, in place of the repository's")
    parser.add_argument("--rx-sdc", help="receiver constraints, in place of the repository's")
    options = parser.parse_args()
    root = Path(options.root)
    sdc_paths = {
        "al_uwb_tx": options.tx_sdc or root / BLOCKS["al_uwb_tx"][2],
        "al_uwb_rx": options.rx_sdc or root / BLOCKS["al_uwb_rx"][2],
    }

    # Read ports, links and constraints
    try:
        ports = {block: read_ports(root / source, block) for block, (_, source, _) in BLOCKS.items()}
        links = find_links(root, ports)
        delays = {block: read_sdc(sdc_paths[block], ports[block]) for block in BLOCKS}
    except (OSError, ParseError) as error:
        print(f"budgets: fail: {error}")
        return 1
    if not links:
        print(f"budgets: fail: no net between the blocks found in {BENCH}")
        return 1
    print(f"budgets: {len(links)} nets between the blocks in {BENCH}")

    # Compare each driver's minimum output delay with its loads' largest minimum input delay
    failures = 0
    compared = 0
    for signal, (sources, load_ports) in sorted(links.items()):
        needs = []
        for block, port in load_ports:
            entry = delays[block].get(("input", "min", port))
            if entry is None:
                print(f"budgets: fail: {block}.{port} has no minimum input delay")
                failures += 1
                continue
            needs.append(entry[0])
            print(f"budgets: {signal}: {block}.{port} minimum input delay {entry[0]:g} ps "
                  f"({sdc_paths[block]}:{entry[1]})")
        if not needs:
            continue
        need = max(needs)
        for block, port in sources:
            compared += 1
            entry = delays[block].get(("output", "min", port))
            if entry is None:
                print(f"budgets: fail: {block}.{port} has no minimum output delay")
                failures += 1
                continue
            verdict = "agrees" if entry[0] == -need else f"fail: expected {-need:g} ps"
            print(f"budgets: {signal}: {block}.{port} minimum output delay {entry[0]:g} ps "
                  f"({sdc_paths[block]}:{entry[1]}) {verdict}")
            if entry[0] != -need:
                failures += 1

    print(f"budgets: {compared} drivers compared, {failures} failed")
    return 1 if failures or not compared else 0


if __name__ == "__main__":
    sys.exit(main())
