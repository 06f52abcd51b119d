#!/usr/bin/env python3

import argparse
import itertools
import re
import sys

PRIMITIVES = {
    "and": lambda values: all(values),
    "or": lambda values: any(values),
    "nand": lambda values: not all(values),
    "nor": lambda values: not any(values),
    "xor": lambda values: sum(values) % 2 == 1,
    "xnor": lambda values: sum(values) % 2 == 0,
    "buf": lambda values: values[0],
    "not": lambda values: not values[0],
}
CONSTANTS = {"1'b0": False, "1'b1": True}


class CellError(Exception):
    pass


# PDK MODELS
def read_cells(paths):
    cells = {}
    for path in paths:
        with open(path) as handle:
            text = handle.read()
        for match in re.finditer(r"^module\s+(\w+)\s*\(([^)]*)\);(.*?)^endmodule", text, re.M | re.S):
            name, body = match.group(1), match.group(3)
            body = re.sub(r"^\s*specify\b.*?^\s*endspecify\b", "", body, flags=re.M | re.S)
            body = re.sub(r"//[^\n]*", "", body)
            cells[name] = (path, [port.strip() for port in match.group(2).split(",")], body, match.group(0))
    return cells


def parse_cell(name, ports, body):
    inputs, outputs, gates = [], [], []
    for statement in body.split(";"):
        statement = " ".join(statement.split())
        if not statement:
            continue
        words = statement.split(" ", 1)
        if words[0] in ("input", "output"):
            names = [item.strip() for item in words[1].split(",")]
            (inputs if words[0] == "input" else outputs).extend(names)
        elif words[0] == "wire":
            continue
        elif words[0] in PRIMITIVES:
            gate = re.fullmatch(r"(\w+)\s*(\w+\s*)?\((.*)\)", statement)
            if not gate:
                raise CellError(f"{name}: cannot read '{statement}'")
            terminals = [item.strip() for item in gate.group(3).split(",")]
            gates.append((words[0], terminals[0], terminals[1:]))
        else:
            raise CellError(f"{name}: '{statement}' is not a gate primitive")
    if sorted(inputs + outputs) != sorted(ports):
        raise CellError(f"{name}: port list and declarations differ")
    if not outputs or not gates:
        raise CellError(f"{name}: no outputs or no gates")
    return inputs, outputs, gates


def truth_tables(name, inputs, outputs, gates):
    tables = {output: [] for output in outputs}
    for values in itertools.product((False, True), repeat=len(inputs)):
        nets = dict(zip(inputs, values))
        nets.update(CONSTANTS)
        pending = list(gates)
        while pending:
            ready = [gate for gate in pending if all(term in nets for term in gate[2])]
            if not ready:
                raise CellError(f"{name}: gate loop or undriven net")
            for kind, output, terminals in ready:
                nets[output] = PRIMITIVES[kind]([nets[term] for term in terminals])
                pending.remove((kind, output, terminals))
        for output in outputs:
            tables[output].append(nets[output])
    return tables


# MINIMIZATION
# Cubes are (mask, value) pairs over the input index bits, where bit i of an
# index is input i counted from the last input (itertools.product order).
def prime_implicants(minterms, width):
    current = {((1 << width) - 1, term) for term in minterms}
    primes = set()
    while current:
        merged, used = set(), set()
        cubes = sorted(current)
        for first, second in itertools.combinations(cubes, 2):
            if first[0] != second[0]:
                continue
            difference = first[1] ^ second[1]
            if difference and difference & (difference - 1) == 0:
                merged.add((first[0] & ~difference, first[1] & ~difference))
                used.update((first, second))
        primes |= current - used
        current = merged
    return primes


def covers(cube, term):
    return term & cube[0] == cube[1]


def cover(minterms, width):
    if not minterms:
        return []
    primes = sorted(prime_implicants(minterms, width), key=lambda cube: -bin(cube[0]).count("0"))
    left, chosen = set(minterms), []
    for term in minterms:
        owners = [cube for cube in primes if covers(cube, term)]
        if len(owners) == 1 and owners[0] not in chosen:
            chosen.append(owners[0])
    for cube in chosen:
        left -= {term for term in left if covers(cube, term)}
    while left:
        best = max(primes, key=lambda cube: (sum(covers(cube, term) for term in left), -bin(cube[0]).count("1")))
        chosen.append(best)
        left -= {term for term in left if covers(best, term)}
    return chosen


def literals(cube, inputs):
    width = len(inputs)
    result = []
    for position, name in enumerate(inputs):
        bit = 1 << (width - 1 - position)
        if cube[0] & bit:
            result.append((name, bool(cube[1] & bit)))
    return result


def sum_of_products(cubes, inputs):
    terms = []
    for cube in cubes:
        parts = [name if positive else f"~{name}" for name, positive in literals(cube, inputs)]
        terms.append(" & ".join(parts) if parts else "1'b1")
    return " | ".join(f"({term})" if " & " in term and len(terms) > 1 else term for term in terms)


def product_of_sums(cubes, inputs):
    factors = []
    for cube in cubes:
        parts = [f"~{name}" if positive else name for name, positive in literals(cube, inputs)]
        factors.append(" | ".join(parts) if parts else "1'b0")
    return " & ".join(f"({factor})" if " | " in factor and len(factors) > 1 else factor for factor in factors)


def parity(table, inputs):
    width = len(inputs)
    for size in range(2, width + 1):
        for chosen in itertools.combinations(range(width), size):
            mask = sum(1 << (width - 1 - position) for position in chosen)
            for inverted in (False, True):
                if all(table[index] == ((bin(index & mask).count("1") % 2 == 1) != inverted) for index in range(len(table))):
                    expression = " ^ ".join(inputs[position] for position in chosen)
                    return f"~({expression})" if inverted else expression
    return None


def expression(table, inputs):
    width = len(inputs)
    ones = [index for index, value in enumerate(table) if value]
    zeros = [index for index, value in enumerate(table) if not value]
    if not zeros:
        return "1'b1"
    if not ones:
        return "1'b0"
    odd = parity(table, inputs)
    if odd:
        return odd

    # Keep the shorter of the two-level forms of the function and of its complement.
    candidates = []
    true_cover = cover(ones, width)
    false_cover = cover(zeros, width)
    candidates.append(sum_of_products(true_cover, inputs))
    candidates.append(product_of_sums(false_cover, inputs))
    candidates.append(f"~({sum_of_products(false_cover, inputs)})")
    candidates.append(f"~({product_of_sums(true_cover, inputs)})")
    return min(candidates, key=lambda text: (len(re.findall(r"[&|^~]", text)), len(text)))


def evaluate(text, inputs, values):
    # Python's bitwise operators on 0 and 1 keep Verilog's precedence, and bit 0
    # of the result is the logic value.
    python = text.replace("1'b1", "1").replace("1'b0", "0")
    environment = {name: int(value) for name, value in zip(inputs, values)}
    return bool(eval(python, {"__builtins__": {}}, environment) & 1)


# OUTPUT
def model(name, cell):
    path, ports, body, _ = cell
    inputs, outputs, gates = parse_cell(name, ports, body)
    tables = truth_tables(name, inputs, outputs, gates)
    lines = [f"module {name} ({', '.join(ports)});"]
    if inputs:
        lines.append(f"  input {', '.join(inputs)};")
    lines.append(f"  output {', '.join(outputs)};")
    for output in outputs:
        text = expression(tables[output], inputs)
        for index, values in enumerate(itertools.product((False, True), repeat=len(inputs))):
            if evaluate(text, inputs, values) != tables[output][index]:
                raise CellError(f"{name}: model of {output} differs from {path} at input {index}")
        lines.append(f"  assign {output} = {text};")
    lines.append("endmodule")
    return "\n".join(lines)


# INSTANCE GROUPS
# Verilator's inliner counts the instances of a module once for each of them,
# so its time grows with the square of the instances of one cell type. The
# netlist copy gives every group of instances its own copy of the model.
INSTANCE = re.compile(r"^(\s*)(\w+)(\s+\S+\s*\()\s*$")


def split_netlist(source, group, names):
    counts = {}
    lines = []
    with open(source) as handle:
        for line in handle:
            match = INSTANCE.match(line.rstrip("\n"))
            if match and match.group(2) in names:
                cell = match.group(2)
                index = counts.get(cell, 0)
                counts[cell] = index + 1
                if index >= group:
                    line = f"{match.group(1)}{cell}_g{index // group}{match.group(3)}\n"
            lines.append(line)
    copies = {cell: (count + group - 1) // group for cell, count in counts.items()}
    return "".join(lines), copies


def renamed(text, name, copy):
    return re.sub(rf"^module\s+{name}\b", f"module {name}_g{copy}", text, count=1, flags=re.M)


def write_if_changed(path, text):
    try:
        with open(path) as handle:
            if handle.read() == text:
                return
    except FileNotFoundError:
        pass
    with open(path, "w") as handle:
        handle.write(text)


def main():
    parser = argparse.ArgumentParser(description="Two-state functional models of ASAP7 cells for Verilator")
    parser.add_argument("--out", required=True)
    parser.add_argument("--cells", required=True, help="file with one cell name a line")
    parser.add_argument("--netlist", help="netlist whose instances are spread over model copies")
    parser.add_argument("--netlist-out", help="the netlist with the renamed instances")
    parser.add_argument("--group", type=int, default=500, help="instances per model copy")
    parser.add_argument("--copy", action="append", default=[], help="file of models that are copied unchanged")
    parser.add_argument("models", nargs="+", help="PDK Verilog files")
    arguments = parser.parse_args()
    if bool(arguments.netlist) != bool(arguments.netlist_out) or arguments.group < 1:
        parser.error("--netlist and --netlist-out go together, and --group must be positive")

    library = read_cells(arguments.models)
    with open(arguments.cells) as handle:
        wanted = sorted({line.strip() for line in handle if line.strip()})
    models, errors = {}, []
    for name in wanted:
        if name not in library:
            errors.append(f"{name}: no model in the PDK files")
            continue
        try:
            models[name] = model(name, library[name])
        except CellError as error:
            errors.append(str(error))
    if errors:
        for error in errors:
            print(f"FAIL gate models: {error}", file=sys.stderr)
        return 1

    # Copy 0 keeps the cell's own name, so the files that define it stay in use.
    texts = [models[name] for name in wanted]
    if arguments.netlist:
        others = {name: cell[3] for name, cell in read_cells(arguments.copy).items()}
        sources = dict(others, **models)
        netlist, copies = split_netlist(arguments.netlist, arguments.group, set(sources))
        for name in sorted(copies):
            texts.extend(renamed(sources[name], name, copy) for copy in range(1, copies[name]))
        write_if_changed(arguments.netlist_out, netlist)

    write_if_changed(arguments.out, "\n\n".join(texts) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
