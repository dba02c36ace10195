import collections
import os
import re
import sys

MODULE = re.compile(r"^module\s+(\\\S+|[\w$]+)\s*(.*?)^endmodule", re.M | re.S)
STATEMENT = re.compile(r"(?:\\\S*\s|[^;\\])*;")
DIRECTION = re.compile(
    r"\b(input|output|inout)\b((?:\\\S*\s|[^;\\])*?)(?=\binput\b|\boutput\b|\binout\b|;|\)\s*;)", re.S)
DECLARATION = re.compile(
    r"^\s*(input|output|inout|wire|reg)\b\s*(?:signed\s*)?(?:\[\s*(-?\d+)\s*:\s*(-?\d+)\s*\])?(.*);$", re.S)
INSTANCE = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\((.*)\)\s*;$", re.S)
PIN = re.compile(r"\.(\w+)\s*\(((?:\\\S*\s|[^()\\])*)\)")
ASSIGN = re.compile(r"^\s*assign\s+(.*?)\s*=\s*(.*);$", re.S)
FLOP = re.compile(r"^(DFF|SDF)")
TOKEN = re.compile(
    r"\\\S+|[A-Za-z_][\w$]*|\d+'[sS]?[bBhHdD][0-9a-fA-FxXzZ_]+|\d+|\[\s*\d+\s*(?::\s*\d+\s*)?\]|[{},]")


def fail(message):
    print("gate_cone: " + message)
    sys.exit(1)


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", " ", text)


def cell_pins(paths):
    pins = {}
    for path in paths:
        with open(path) as handle:
            text = strip_comments(handle.read())
        for match in MODULE.finditer(text):
            directions = {}
            for found in DIRECTION.finditer(match.group(2)):
                names = re.sub(r"\b(wire|reg|signed)\b|\[[^\]]*\]", " ", found.group(2))
                for name in names.replace(",", " ").split():
                    directions[name] = found.group(1)
            pins[match.group(1)] = directions
    return pins


class Module:

    def __init__(self, name, text, header, body_start, body):
        self.name = name
        self.text = text
        self.header = header
        self.ranges = {}
        self.ports = {}
        self.statements = []
        self.instances = []
        self.drivers = {}
        self.parents = []
        offset = body_start
        for match in STATEMENT.finditer(body):
            self.statements.append((offset + match.start(), offset + match.end()))

    def statement(self, number):
        start, end = self.instances[number][2]
        return self.text[start:end]

    def connections(self, number):
        return INSTANCE.match(self.statement(number)).group(3)

    def bits(self, expression):
        result = []
        tokens = TOKEN.findall(expression)
        index = 0
        while index < len(tokens):
            token = tokens[index]
            index += 1
            if token in "{},":
                continue

            # a constant keeps its place with one entry a bit
            if token[0].isdigit():
                if "'" in token:
                    result.extend(["'"] * int(token.split("'")[0]))
                continue
            name = token
            # bits in written order, left index first, as in a concatenation
            if index < len(tokens) and tokens[index].startswith("["):
                select = tokens[index][1:-1].split(":")
                index += 1
                left = int(select[0])
                right = int(select[-1])
            elif name in self.ranges:
                left, right = self.ranges[name]
            else:
                result.append(name)
                continue
            step = -1 if left >= right else 1
            for bit in range(left, right + step, step):
                result.append("%s[%d]" % (name, bit))
        return result


def parse(path, modules):
    with open(path) as handle:
        text = handle.read()
    for match in MODULE.finditer(text):
        body = match.group(2)
        header_end = body.index(";") + 1
        module = Module(match.group(1), text, (match.start(), match.start(2) + header_end),
                        match.start(2) + header_end, body[header_end:])
        for start, end in module.statements:
            statement = text[start:end]
            declared = DECLARATION.match(statement)
            if declared:
                names = declared.group(4).replace(",", " ").split()
                for name in names:
                    if declared.group(2) is not None:
                        module.ranges[name] = (int(declared.group(2)), int(declared.group(3)))
                    if declared.group(1) != "wire" and declared.group(1) != "reg":
                        module.ports[name] = declared.group(1)
                continue
            assigned = ASSIGN.match(statement)
            if assigned:
                module.instances.append(("assign", None, (start, end)))
                continue
            instance = INSTANCE.match(statement)
            if not instance:
                fail("%s: unparsed statement %r" % (path, statement.strip()[:80]))
            module.instances.append(("cell", instance.group(1), (start, end)))
        if module.name in modules:
            fail("module %s defined twice" % module.name)
        modules[module.name] = module


def load(netlists, models):
    pins = cell_pins(models)
    modules = {}
    for path in netlists:
        parse(path, modules)

    # drivers of every net bit, and where each module is instantiated
    for module in modules.values():
        for number, (kind, cell_type, _) in enumerate(module.instances):
            if kind == "assign":
                assigned = ASSIGN.match(module.statement(number))
                for bit in module.bits(assigned.group(1)):
                    module.drivers[bit] = number
                continue
            if cell_type in modules:
                directions = modules[cell_type].ports
                modules[cell_type].parents.append((module, number))
            elif cell_type in pins:
                directions = pins[cell_type]
            else:
                fail("%s: no model for cell type %s" % (module.name, cell_type))
            for pin, expression in PIN.findall(module.connections(number)):
                if pin not in directions:
                    fail("%s: cell type %s has no pin %s" % (module.name, cell_type, pin))
                if directions[pin] != "input":
                    for bit in module.bits(expression):
                        module.drivers[bit] = number
    return modules, pins


# usage: gate_cone.py BENCH TOP OUT NETLIST... -- CELL_MODEL...
def main():
    arguments = sys.argv[1:]
    split = arguments.index("--")
    bench, top, out = arguments[:3]
    netlists = arguments[3:split]
    models = arguments[split + 1:]

    # watched outputs of the bench, through its helper wires, as dut ports
    with open(bench) as handle:
        text = strip_comments(handle.read())
    helpers = {}
    for match in re.finditer(r"\bwire\s*(?:\[[^\]]*\])?\s*(\w+)\s*=\s*([^;]*);", text):
        helpers[match.group(1)] = match.group(2)
    connected = {}
    for match in re.finditer(r"\.(\w+)\s*\(\s*(\w+)\s*\)", text):
        connected[match.group(2)] = match.group(1)
    watched = set()
    pending = ["watched", "low_in_reset"]
    while pending:
        name = pending.pop()
        if name in helpers:
            pending.extend(re.findall(r"[A-Za-z_]\w*", helpers[name]))
        elif name in connected:
            watched.add(connected[name])
    if not watched:
        fail("%s watches no output" % bench)

    # clock edges of a run, from the shared sequence
    with open(os.path.join(os.path.dirname(bench), "fi_gate_run.vh")) as handle:
        run = handle.read()
    cycles = [re.search(r"localparam %s = (\d+);" % name, run) for name in ("RESET_CYCLES", "CHECK_CYCLES")]
    if None in cycles:
        fail("no cycle counts in fi_gate_run.vh")
    stages = sum(int(found.group(1)) for found in cycles) + 2

    modules, pins = load(netlists, models)
    if top not in modules:
        fail("no module %s" % top)

    # Walk back from the watched ports through cells, flops, macros and parts,
    # nearest flop stage first. A flop more stages away than the testbench
    # has clock edges cannot reach a watched output before the run ends, so
    # the walk stops there and leaves that flop's D input open.
    for port in watched:
        if modules[top].ports.get(port) != "output":
            fail("%s is not an output of %s" % (port, top))
    work = collections.deque((modules[top], bit, 1) for port in sorted(watched)
                             for bit in modules[top].bits(port))
    visited = set()
    kept = set()
    while work:
        module, bit, stage = work.popleft()
        if (module.name, bit) in visited:
            continue
        visited.add((module.name, bit))

        # an input port of a part continues at each instance of it
        name = bit.split("[")[0]
        if module.ports.get(name) == "input":
            for parent, number in module.parents:
                connections = dict(PIN.findall(parent.connections(number)))
                if name in connections:
                    position = module.bits(name).index(bit)
                    work.appendleft((parent, parent.bits(connections[name])[position], stage))
            continue

        number = module.drivers.get(bit)
        if number is None:
            continue
        cell_type = module.instances[number][1]
        if cell_type in modules:
            # a part: only the output bit asked for is followed inside it
            kept.add((module.name, number))
            for pin, expression in PIN.findall(module.connections(number)):
                bits = module.bits(expression)
                if bit in bits:
                    child = modules[cell_type]
                    work.appendleft((child, child.bits(pin)[bits.index(bit)], stage))
            continue
        if (module.name, number) in kept:
            continue
        kept.add((module.name, number))
        if cell_type is None:
            sources = ASSIGN.match(module.statement(number)).group(2)
            work.extendleft((module, source, stage) for source in module.bits(sources))
            continue
        flop = FLOP.match(cell_type)
        for pin, expression in PIN.findall(module.connections(number)):
            if pins[cell_type][pin] != "input":
                continue
            if flop and pin == "D":
                if stage < stages:
                    work.extend((module, source, stage + 1) for source in module.bits(expression))
            else:
                work.extendleft((module, source, stage) for source in module.bits(expression))

    # write the kept cells, every declaration and every assignment
    total = 0
    total_kept = 0
    with open(out, "w") as output:
        for module in modules.values():
            text = module.text
            output.write(text[module.header[0]:module.header[1]] + "\n")
            numbers = {span: number for number, (_, _, span) in enumerate(module.instances)}
            count = 0
            cells = 0
            for start, end in module.statements:
                number = numbers.get((start, end))
                if number is not None and module.instances[number][0] == "cell":
                    if module.instances[number][1] in modules:
                        output.write(text[start:end] + "\n")
                        continue
                    cells += 1
                    if (module.name, number) not in kept:
                        continue
                    count += 1
                output.write(text[start:end] + "\n")
            output.write("endmodule\n\n")
            total += cells
            total_kept += count
            print("gate_cone %s: %d of %d cells kept" % (module.name, count, cells))
    print("gate_cone %s: %d watched ports, %d flop stages, %d of %d cells kept" %
          (top, len(watched), stages, total_kept, total))


if __name__ == "__main__":
    main()
