#!/usr/bin/env python3
# ============================================================================
# unit_borders.py  Border paths between units laid out apart
# ============================================================================

import argparse
import gzip
import re
import sys
from collections import defaultdict
from pathlib import Path

# Allowance for logic of the top between a driver and its receiver, in ps
GLUE_ALLOWANCE = 200


def fail(message):
    raise SystemExit(f"error: {message}")


# ============================================================================
# Border budgets
# ============================================================================

BUDGET_WRITE = re.compile(r"^\s*(?:set|lappend|append)\s+border_budgets\b")
BUDGET_START = re.compile(r"^\s*set\s+border_budgets\s+\{\s*$")
BUDGET_ROW = re.compile(r"^\s*([A-Za-z_]\w*)\s+([A-Za-z_]\w*)\s+(\d+)\s*$")
BUDGET_END = re.compile(r"^\s*\}\s*$")


def read_budgets(path):
    """Stamps of the border_budgets list of the SDC, by unit and port, with
    the line of each row."""
    try:
        lines = path.read_text().splitlines()
    except OSError as error:
        fail(f"cannot read {path}: {error}")
    writes = [number for number, line in enumerate(lines, 1) if BUDGET_WRITE.match(line)]
    if len(writes) != 1:
        fail(f"{path} sets border_budgets {len(writes)} times, where one list is read")
    if not BUDGET_START.match(lines[writes[0] - 1]):
        fail(f"{path}:{writes[0]}: border_budgets is not set as one braced list")

    budgets = {}
    for number, line in enumerate(lines[writes[0]:], writes[0] + 1):
        if BUDGET_END.match(line):
            break
        if not line.strip():
            continue
        row = BUDGET_ROW.match(line)
        if row is None:
            fail(f"{path}:{number}: cannot read the border budget '{line.strip()}'")
        unit, port, stamp = row[1], row[2], int(row[3])
        if (unit, port) in budgets:
            fail(f"{path}:{number}: {unit} {port} has a border budget already")
        budgets[(unit, port)] = (stamp, number)
    else:
        fail(f"{path}: the border_budgets list has no end")
    if not budgets:
        fail(f"{path}: the border_budgets list is empty")
    return budgets


def budget_errors(budgets, units, laid_out, modules, sdc):
    """Rows that name a unit not laid out, a unit this build does not keep,
    or a port that the unit lacks in any of its modules, by unit and port."""
    errors = {}
    for (unit, port), (_, number) in sorted(budgets.items(), key=lambda item: item[1][1]):
        where = f"{sdc}:{number}: {unit} {port}"
        if unit not in laid_out:
            errors[(unit, port)] = f"{where}: {unit} is not laid out"
        elif unit not in units:
            errors[(unit, port)] = f"{where}: {unit} is laid out but is no unit of this check"
        else:
            lacking = [name for name, module in modules.items()
                       if unit_of(name, [unit]) and port not in module.ports]
            if lacking:
                errors[(unit, port)] = f"{where}: {', '.join(lacking)} has no port {port}"
    return errors


def budget_state(budgets, finding):
    """Stamps of a finding and whether they add up, plus the glue allowance
    where the top has logic between the two."""
    driver = budgets.get((finding["driver"], finding["driver_port"]), (None,))[0]
    receiver = budgets.get((finding["receiver"], finding["receiver_port"]), (None,))[0]
    if driver is None or receiver is None:
        return driver, receiver, "none"
    allowance = GLUE_ALLOWANCE if finding["glue"] == "logic" else 0
    return driver, receiver, "holds" if receiver >= driver + allowance else "does not hold"


# ============================================================================
# Liberty
# ============================================================================

LIBERTY_TOKEN = re.compile(
    r"""\s*(?:
        (?P<open>[A-Za-z_][\w.]*)\s*\((?P<args>[^)]*)\)\s*\{
      | (?P<close>\})
      | (?P<name>[A-Za-z_][\w.]*)\s*:\s*(?P<value>"[^"]*"|[^;"\n{}]*?)[ \t]*(?:;|\n)
      | (?P<complex>[A-Za-z_][\w.]*)\s*\((?P<cargs>[^)]*)\)\s*;?
      | (?P<end>\Z)
    )""",
    re.X,
)


class LibraryCell:
    def __init__(self, name):
        self.name = name
        self.pins = {}
        self.functions = {}
        self.groups = set()
        self.gating = False

    def kind(self):
        if self.gating:
            return "clock gate"
        if "memory" in self.groups:
            return "macro"
        if self.groups & {"ff", "latch", "ff_bank", "latch_bank"}:
            return "register"
        inputs = [pin for pin, (direction, _) in self.pins.items() if direction == "input"]
        outputs = [pin for pin, (direction, _) in self.pins.items() if direction == "output"]
        if not outputs:
            return None
        if any(pin not in self.functions for pin in outputs):
            return None
        if len(inputs) == 0 and all(self.functions[pin] in ("0", "1") for pin in outputs):
            return "constant"
        if len(inputs) == 1 and len(outputs) == 1:
            function = self.functions[outputs[0]]
            if function == inputs[0]:
                return "buffer"
            if function in (f"!{inputs[0]}", f"{inputs[0]}'"):
                return "inverter"
        return "logic"


def normal_function(text):
    text = text.strip().strip('"').replace(" ", "")
    while text.startswith("(") and text.endswith(")") and balanced(text[1:-1]):
        text = text[1:-1]
    return re.sub(r"^!\((\w+)\)$", r"!\1", text)


def balanced(text):
    depth = 0
    for character in text:
        depth += {"(": 1, ")": -1}.get(character, 0)
        if depth < 0:
            return False
    return depth == 0


def read_liberty(path):
    opener = gzip.open if path.suffix == ".gz" else open
    try:
        with opener(path, "rt", errors="replace") as stream:
            text = stream.read()
    except OSError as error:
        fail(f"cannot read {path}: {error}")
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    text = re.sub(r"\\\r?\n", " ", text)

    cells = {}
    bus_types = {}
    stack = []
    cell = None
    pin = None
    position = 0
    while True:
        match = LIBERTY_TOKEN.match(text, position)
        if match is None:
            line = text.count("\n", 0, position) + 1
            fail(f"{path}: cannot parse the Liberty text near line {line}")
        position = match.end()
        if match["end"] is not None:
            break
        if match["open"]:
            group, args = match["open"], match["args"].strip().strip('"')
            stack.append((group, args))
            if group == "cell" and len(stack) == 2:
                cell = cells[args] = LibraryCell(args)
            elif group == "type" and len(stack) == 2:
                bus_types[args] = {}
            elif cell is not None and group in ("pin", "bus") and len(stack) == 3:
                pin = args
                cell.pins[pin] = [None, None]
            elif cell is not None and len(stack) == 3:
                cell.groups.add(group)
        elif match["close"]:
            if not stack:
                fail(f"{path}: unbalanced braces")
            group, _ = stack.pop()
            if len(stack) == 1 and group == "cell":
                cell = None
            if len(stack) == 2 and group in ("pin", "bus"):
                pin = None
        elif match["name"]:
            name, value = match["name"], match["value"].strip().strip('"')
            if len(stack) == 2 and stack[-1][0] == "type":
                bus_types[stack[-1][1]][name] = value
            elif cell is not None and len(stack) == 2 and name == "clock_gating_integrated_cell":
                cell.gating = True
            elif pin is not None and len(stack) == 3:
                if name == "direction":
                    cell.pins[pin][0] = value
                elif name == "bus_type":
                    cell.pins[pin][1] = value
                elif name == "function":
                    cell.functions[pin] = normal_function(value)
    if stack:
        fail(f"{path}: the text ends inside a group")

    for cell in cells.values():
        for pin, (direction, bus_type) in list(cell.pins.items()):
            if bus_type is None:
                cell.pins[pin] = (direction, None)
                continue
            if bus_type not in bus_types:
                fail(f"{path}: bus {cell.name}.{pin} has the unknown type {bus_type}")
            fields = bus_types[bus_type]
            first, last = int(fields["bit_from"]), int(fields["bit_to"])
            step = -1 if first > last else 1
            cell.pins[pin] = (direction, list(range(first, last + step, step)))
    return cells


def read_libraries(paths):
    cells = {}
    for path in paths:
        if not path.is_file():
            fail(f"Liberty file {path} does not exist")
        for name, cell in read_liberty(path).items():
            cells.setdefault(name, cell)
    if not cells:
        fail("the Liberty files hold no cell")
    return cells


# ============================================================================
# Netlist
# ============================================================================

DECLARATION = re.compile(r"^(input|output|inout|wire)\s+(?:\[(-?\d+):(-?\d+)\]\s*)?(.+)$", re.S)
ASSIGNMENT = re.compile(r"^assign\s+(.+?)\s*=\s*(.+)$", re.S)
INSTANCE = re.compile(r"^(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\((.*)\)$", re.S)
CONNECTION = re.compile(r"\.([A-Za-z_][\w$]*)\s*\(([^()]*)\)")
CONSTANT = re.compile(r"^(\d+)'[sS]?([bBhHoOdD])([0-9a-fA-FxXzZ_?]+)$")
SELECT = re.compile(r"^(\\\S+\s|[A-Za-z_][\w$]*)\s*(?:\[\s*(-?\d+)\s*(?::\s*(-?\d+)\s*)?\])?$")


class Module:
    def __init__(self, name, ports):
        self.name = name
        self.port_order = ports
        self.ports = {}
        self.ranges = {}
        self.instances = []
        self.assigns = []

    def bits(self, name):
        indices = self.ranges.get(name)
        if indices is None:
            return [name]
        return [f"{name}[{index}]" for index in indices]


def constant_bits(width, base, digits):
    digits = digits.replace("_", "").lower()
    if base in "bB":
        text = digits
    elif base in "hH":
        text = "".join("xxxx" if digit == "x" else "zzzz" if digit == "z" else f"{int(digit, 16):04b}"
                       for digit in digits)
    elif base in "oO":
        text = "".join("xxx" if digit == "x" else "zzz" if digit == "z" else f"{int(digit, 8):03b}"
                       for digit in digits)
    else:
        text = f"{int(digits):b}"
    text = text[-width:].rjust(width, "0")
    return [f"'{bit}" for bit in text]


def split_items(text):
    """Comma-separated items of a concatenation, braces kept whole."""
    items, depth, start = [], 0, 0
    for position, character in enumerate(text):
        if character == "{":
            depth += 1
        elif character == "}":
            depth -= 1
        elif character == "," and depth == 0:
            items.append(text[start:position].strip())
            start = position + 1
    items.append(text[start:].strip())
    return items


def expression_bits(module, text):
    """Bits of a connection or assignment, most significant first. A constant
    bit is '0, '1, 'x or 'z."""
    text = text.strip()
    if not text:
        return []
    if text.startswith("{") and text.endswith("}"):
        inner = text[1:-1].strip()
        replication = re.match(r"^(\d+)\s*(\{.*\})$", inner, re.S)
        if replication:
            return int(replication[1]) * expression_bits(module, replication[2])
        bits = []
        for item in split_items(inner):
            if not item:
                fail(f"empty item in '{text[:80]}' of {module.name}")
            bits.extend(expression_bits(module, item))
        return bits
    constant = CONSTANT.match(text)
    if constant:
        return constant_bits(int(constant[1]), constant[2], constant[3])
    select = SELECT.match(text + (" " if text.startswith("\\") else ""))
    if select is None:
        fail(f"cannot read the expression '{text[:80]}' in {module.name}")
    name = select[1].strip()
    if select[2] is None:
        return module.bits(name)
    if name not in module.ranges:
        fail(f"{name} is selected in {module.name} but has no range")
    if select[3] is None:
        return [f"{name}[{select[2]}]"]
    first, last = int(select[2]), int(select[3])
    step = -1 if first > last else 1
    return [f"{name}[{index}]" for index in range(first, last + step, step)]


def statements(path):
    """Module headers and statements of a structural netlist, one at a time."""
    try:
        stream = open(path, errors="replace")
    except OSError as error:
        fail(f"cannot read {path}: {error}")
    with stream:
        buffer = []
        comment = False
        for number, line in enumerate(stream, 1):
            if comment or "/*" in line:
                kept = []
                rest = line
                while rest:
                    if comment:
                        end = rest.find("*/")
                        if end < 0:
                            rest = ""
                        else:
                            comment, rest = False, rest[end + 2:]
                    else:
                        start = rest.find("/*")
                        if start < 0:
                            kept.append(rest)
                            rest = ""
                        else:
                            kept.append(rest[:start])
                            comment, rest = True, rest[start + 2:]
                line = " ".join(kept)
            if "//" in line and "\\" not in line:
                line = line[:line.index("//")]
            stripped = line.strip()
            if not stripped:
                continue
            if stripped == "endmodule" and not buffer:
                yield number, "endmodule"
                continue
            buffer.append(stripped)
            if stripped.endswith(";"):
                yield number, " ".join(buffer)[:-1].strip()
                buffer = []
        if buffer or comment:
            fail(f"{path} ends inside a statement")


def read_netlist(path):
    if not path.is_file():
        fail(f"netlist {path} does not exist")
    modules = {}
    module = None
    for number, text in statements(path):
        if text == "endmodule":
            if module is None:
                fail(f"{path}:{number}: endmodule outside a module")
            modules[module.name] = module
            module = None
            continue
        if text.startswith("module "):
            header = re.match(r"^module\s+(\\\S+|[A-Za-z_][\w$]*)\s*\((.*)\)$", text, re.S)
            if module is not None or header is None:
                fail(f"{path}:{number}: cannot read the module header")
            ports = [port.strip() for port in header[2].split(",") if port.strip()]
            module = Module(header[1], ports)
            continue
        if module is None:
            fail(f"{path}:{number}: statement outside a module")
        declaration = DECLARATION.match(text)
        if declaration:
            kind = declaration[1]
            if kind == "inout":
                fail(f"{path}:{number}: inout port in {module.name}")
            names = [name.strip() for name in declaration[4].split(",")]
            for name in names:
                if declaration[2] is not None:
                    first, last = int(declaration[2]), int(declaration[3])
                    step = -1 if first > last else 1
                    module.ranges[name] = list(range(first, last + step, step))
                if kind != "wire":
                    module.ports[name] = kind
            continue
        assignment = ASSIGNMENT.match(text)
        if assignment:
            module.assigns.append((assignment[1], assignment[2]))
            continue
        instance = INSTANCE.match(text)
        if instance:
            body = instance[3]
            pins = {}
            for connection in CONNECTION.finditer(body):
                if connection[1] in pins:
                    fail(f"{path}:{number}: pin {connection[1]} given twice")
                pins[connection[1]] = connection[2]
            rest = CONNECTION.sub("", body).replace(",", "").strip()
            if rest:
                fail(f"{path}:{number}: cannot read the connections of {instance[2]}")
            module.instances.append((instance[1], instance[2].strip(), pins))
            continue
        fail(f"{path}:{number}: cannot read '{text[:80]}'")
    if module is not None:
        fail(f"{path} ends inside module {module.name}")
    if not modules:
        fail(f"{path} holds no module")
    for module in modules.values():
        missing = [port for port in module.port_order if port not in module.ports]
        if missing:
            fail(f"{module.name} has no direction for {', '.join(missing[:5])}")
    return modules


# ============================================================================
# Graph of one module
# ============================================================================

COMBINATIONAL = {"logic": 1, "buffer": 0, "inverter": 0}
SEQUENTIAL = {"register", "macro", "clock gate"}


class Graph:
    """Bit nets of one module. Cells are the library cells; instances of
    other modules are kept apart with their pins."""

    def __init__(self, module, cells, modules):
        self.module = module
        self.ids = {}
        self.names = []
        self.parent = []
        self.cell_kind = []
        self.cell_name = []
        self.cell_inputs = []
        self.cell_outputs = []
        self.blocks = []

        pending = []
        for type_name, instance_name, pins in module.instances:
            if type_name in cells:
                pending.append(self.add_cell(cells[type_name], instance_name, pins))
            elif type_name in modules:
                self.blocks.append(self.add_block(modules[type_name], instance_name, pins))
            else:
                fail(f"{module.name}: {instance_name} is of type {type_name}, which is neither a "
                     f"library cell nor a module of the netlist")
        for left, right in module.assigns:
            left_bits = expression_bits(module, left)
            right_bits = expression_bits(module, right)
            if len(left_bits) != len(right_bits):
                fail(f"{module.name}: assign {left} = {right} joins {len(left_bits)} bits to {len(right_bits)}")
            for left_bit, right_bit in zip(left_bits, right_bits):
                if left_bit.startswith("'"):
                    fail(f"{module.name}: assign to a constant")
                self.join(self.net(left_bit), self.net(right_bit))

        self.finish(pending)

    # Nets, joined by assignments
    def net(self, bit):
        number = self.ids.get(bit)
        if number is None:
            number = self.ids[bit] = len(self.names)
            self.names.append(bit)
            self.parent.append(number)
        return number

    def find(self, number):
        root = number
        while self.parent[root] != root:
            root = self.parent[root]
        while self.parent[number] != root:
            self.parent[number], number = root, self.parent[number]
        return root

    def join(self, first, second):
        first, second = self.find(first), self.find(second)
        if first != second:
            if self.names[second].startswith("'"):
                first, second = second, first
            self.parent[second] = first

    def pin_bits(self, owner, pin, width, text):
        bits = expression_bits(self.module, text)
        if "'x" in bits or "'z" in bits:
            fail(f"{self.module.name}: pin {pin} of {owner} is tied to x or z")
        if len(bits) != width:
            fail(f"{self.module.name}: pin {pin} of {owner} takes {width} bits and is given {len(bits)}")
        return [self.net(bit) for bit in bits]

    def add_cell(self, cell, instance_name, pins):
        kind = cell.kind()
        if kind is None:
            fail(f"cell {cell.name} ({instance_name} in {self.module.name}) cannot be classified")
        inputs, outputs = [], []
        for pin, text in pins.items():
            if pin not in cell.pins:
                fail(f"{self.module.name}: {instance_name} names pin {pin}, which {cell.name} does not have")
            direction, bus = cell.pins[pin]
            nets = self.pin_bits(instance_name, pin, 1 if bus is None else len(bus), text)
            if direction == "input":
                inputs.extend(nets)
            elif direction == "output":
                outputs.extend(nets)
            else:
                fail(f"{cell.name}.{pin} has the direction {direction}")
        open_inputs = [pin for pin, (direction, _) in cell.pins.items() if direction == "input" and pin not in pins]
        if open_inputs:
            fail(f"{self.module.name}: input {open_inputs[0]} of {instance_name} ({cell.name}) has no connection")
        return kind, instance_name, inputs, outputs

    def add_block(self, module, instance_name, pins):
        connected = {}
        for port in module.port_order:
            if port not in pins:
                fail(f"{self.module.name}: port {port} of {instance_name} ({module.name}) has no connection")
            text = pins[port]
            if not text.strip():
                fail(f"{self.module.name}: port {port} of {instance_name} ({module.name}) is left open")
            connected[port] = self.pin_bits(instance_name, port, len(module.bits(port)), text)
        extra = set(pins) - set(module.port_order)
        if extra:
            fail(f"{self.module.name}: {instance_name} names ports {sorted(extra)} that {module.name} lacks")
        return module, instance_name, connected

    def finish(self, pending):
        for number in range(len(self.names)):
            self.find(number)
        self.drivers = defaultdict(list)
        self.loads = defaultdict(list)
        for index, (kind, name, inputs, outputs) in enumerate(pending):
            inputs = [self.find(net) for net in inputs]
            outputs = [self.find(net) for net in outputs]
            self.cell_kind.append(kind)
            self.cell_name.append(name)
            self.cell_inputs.append(inputs)
            self.cell_outputs.append(outputs)
            for net in inputs:
                self.loads[net].append(index)
            for net in outputs:
                self.drivers[net].append(("cell", index))
        for module, name, connected in self.blocks:
            for port, nets in connected.items():
                connected[port] = [self.find(net) for net in nets]
                if module.ports[port] == "output":
                    for net in connected[port]:
                        self.drivers[net].append(("block", name))
        self.port_nets = {}
        for port in self.module.port_order:
            nets = [self.find(self.net(bit)) for bit in self.module.bits(port)]
            self.port_nets[port] = nets
            if self.module.ports[port] == "input":
                for net in nets:
                    self.drivers[net].append(("port", port))
        for net, drivers in self.drivers.items():
            if len(drivers) > 1:
                fail(f"{self.module.name}: net {self.names[net]} has {len(drivers)} drivers")
            if self.names[net].startswith("'"):
                fail(f"{self.module.name}: constant {self.names[net]} is driven by {drivers[0]}")

    def constant(self, net):
        return self.names[net].startswith("'")

    def order(self):
        """Combinational cells, each after the cells that drive its inputs."""
        waiting = {}
        ready = []
        for index, kind in enumerate(self.cell_kind):
            if kind not in COMBINATIONAL:
                continue
            count = 0
            for net in self.cell_inputs[index]:
                driver = self.drivers.get(net)
                if driver and driver[0][0] == "cell" and self.cell_kind[driver[0][1]] in COMBINATIONAL:
                    count += 1
            waiting[index] = count
            if count == 0:
                ready.append(index)
        order = []
        while ready:
            index = ready.pop()
            order.append(index)
            for net in self.cell_outputs[index]:
                for load in self.loads.get(net, ()):
                    if load in waiting:
                        waiting[load] -= 1
                        if waiting[load] == 0:
                            ready.append(load)
        if len(order) != len(waiting):
            fail(f"{self.module.name} has a combinational loop")
        return order


# ============================================================================
# Port classes of a unit
# ============================================================================


def classify_unit(graph):
    """Class, logic depth and feed-through ports of every port bit of a unit
    module. The depth of an input is the most logic cells from it to a
    register or output, and of an output the most from a register or input
    to it. Port sets are kept as bit masks over the port order."""
    if graph.blocks:
        names = sorted({module.name for module, _, _ in graph.blocks})
        fail(f"unit {graph.module.name} holds other modules ({', '.join(names)})")
    order = graph.order()
    count = len(graph.names)
    port_index = {port: index for index, port in enumerate(graph.module.port_order)}

    # Forward: logic from the start points, and the inputs that reach
    arrive = [-1] * count
    inputs_of = [0] * count
    for net, drivers in graph.drivers.items():
        source = drivers[0]
        if source[0] == "port":
            arrive[net], inputs_of[net] = 0, 1 << port_index[source[1]]
        elif source[0] == "cell" and graph.cell_kind[source[1]] in SEQUENTIAL:
            arrive[net] = 0
    for index in order:
        weight = COMBINATIONAL[graph.cell_kind[index]]
        depth, mask = -1, 0
        for net in graph.cell_inputs[index]:
            depth = max(depth, arrive[net])
            mask |= inputs_of[net]
        for net in graph.cell_outputs[index]:
            arrive[net] = depth + weight if depth >= 0 else -1
            inputs_of[net] = mask

    # Backward: logic to the end points, and the outputs reached
    reach = [-1] * count
    outputs_of = [0] * count
    for index, kind in enumerate(graph.cell_kind):
        if kind in SEQUENTIAL:
            for net in graph.cell_inputs[index]:
                reach[net] = max(reach[net], 0)
    for port, nets in graph.port_nets.items():
        if graph.module.ports[port] == "output":
            for net in nets:
                reach[net] = max(reach[net], 0)
                outputs_of[net] |= 1 << port_index[port]
    for index in reversed(order):
        weight = COMBINATIONAL[graph.cell_kind[index]]
        depth, mask = -1, 0
        for net in graph.cell_outputs[index]:
            depth = max(depth, reach[net])
            mask |= outputs_of[net]
        for net in graph.cell_inputs[index]:
            if depth >= 0:
                reach[net] = max(reach[net], depth + weight)
            outputs_of[net] |= mask

    def ports_in(mask):
        return tuple(port for port, index in port_index.items() if mask >> index & 1)

    classes = {}
    for port, nets in graph.port_nets.items():
        direction = graph.module.ports[port]
        for bit, net in zip(graph.module.bits(port), nets):
            if direction == "input":
                through = outputs_of[net]
                if through:
                    kind = "feed-through"
                elif reach[net] < 0:
                    kind = "unread"
                elif reach[net] == 0:
                    kind = "registered"
                else:
                    kind = "logic"
                classes[bit] = (direction, kind, max(reach[net], 0), ports_in(through))
            else:
                through = 0
                if graph.constant(net):
                    kind = "constant"
                elif net not in graph.drivers:
                    fail(f"output {bit} of {graph.module.name} has no driver")
                elif inputs_of[net]:
                    kind, through = "feed-through", inputs_of[net]
                elif arrive[net] < 0:
                    kind = "constant"
                elif arrive[net] == 0:
                    kind = "registered"
                else:
                    kind = "logic"
                classes[bit] = (direction, kind, max(arrive[net], 0), ports_in(through))
    return classes


# ============================================================================
# Borders at the top
# ============================================================================


def unit_of(module_name, units):
    for unit in units:
        if module_name == unit or module_name.startswith((f"{unit}__", f"{unit}$")):
            return unit
    return None


def glue_cone(graph, source, rank):
    """Longest glue path from a net to every net it reaches through
    combinational cells, as (logic cells, any cell) pairs."""
    cone = set()
    stack = [source]
    while stack:
        net = stack.pop()
        for index in graph.loads.get(net, ()):
            if index not in cone and graph.cell_kind[index] in COMBINATIONAL:
                cone.add(index)
                stack.extend(graph.cell_outputs[index])
    best = {source: (0, False)}
    for index in sorted(cone, key=rank.__getitem__):
        reached = [best[net][0] for net in graph.cell_inputs[index] if net in best]
        if not reached:
            continue
        step = (max(reached) + COMBINATIONAL[graph.cell_kind[index]], True)
        for net in graph.cell_outputs[index]:
            if net not in best or step > best[net]:
                best[net] = step
    return best


def border_paths(top, classes, units):
    """Every pair of unit port bits joined through the top's glue."""
    rank = {index: position for position, index in enumerate(top.order())}

    receivers = defaultdict(list)
    for module, instance, connected in top.blocks:
        for port, nets in connected.items():
            if module.ports[port] != "input":
                continue
            for bit, net in zip(module.bits(port), nets):
                if top.constant(net):
                    continue
                if net not in top.drivers:
                    fail(f"input {bit} of {instance} ({module.name}) has no driver in {top.module.name}")
                receivers[net].append((instance, module, port, bit))

    top_outputs = {net for port, nets in top.port_nets.items() if top.module.ports[port] == "output"
                   for net in nets}
    paths = []
    open_outputs = defaultdict(int)
    for module, instance, connected in top.blocks:
        for port, nets in connected.items():
            if module.ports[port] != "output":
                continue
            for bit, net in zip(module.bits(port), nets):
                if top.constant(net):
                    fail(f"output {bit} of {instance} drives a constant")
                if not top.loads.get(net) and not receivers.get(net) and net not in top_outputs:
                    open_outputs[(unit_of(module.name, units), port)] += 1
                    continue
                for reached, (logic, through) in glue_cone(top, net, rank).items():
                    for receiver in receivers.get(reached, ()):
                        glue = "logic" if logic > 0 else "buffers" if through else "none"
                        paths.append(((instance, module, port, bit), receiver, glue, logic))
    return paths, open_outputs


# ============================================================================
# Report
# ============================================================================


def plain(name):
    return name[1:] if name.startswith("\\") else name


def bus_of(bit):
    return re.sub(r"\[\d+\]$", "", bit)


def findings_of(paths, classes, units, budgets):
    groups = {}
    tally = defaultdict(int)
    for (driver_instance, driver_module, driver_port, driver_bit), receiver, glue, glue_logic in paths:
        receiver_instance, receiver_module, receiver_port, receiver_bit = receiver
        _, driver_kind, driver_depth, driver_through = classes[driver_module.name][driver_bit]
        _, receiver_kind, receiver_depth, receiver_through = classes[receiver_module.name][receiver_bit]
        tally[(driver_kind, receiver_kind)] += 1
        if driver_kind not in ("logic", "feed-through") or receiver_kind not in ("logic", "feed-through"):
            continue
        driver_unit = unit_of(driver_module.name, units)
        receiver_unit = unit_of(receiver_module.name, units)
        key = (driver_unit, driver_port, receiver_unit, receiver_port)
        group = groups.setdefault(key, {"bits": set(), "pairs": set(), "glue": set(), "kinds": set(),
                                        "from": set(), "to": set(), "worst": None})
        group["bits"].add((driver_instance, driver_bit, receiver_instance, receiver_bit))
        group["pairs"].add((driver_instance, receiver_instance))
        group["glue"].add(glue)
        group["kinds"].add((driver_kind, receiver_kind))
        group["from"].update(driver_through)
        group["to"].update(receiver_through)
        worst = (driver_depth + glue_logic + receiver_depth, driver_depth, glue_logic, receiver_depth,
                 plain(driver_instance), driver_bit, plain(receiver_instance), receiver_bit)
        if group["worst"] is None or worst[:4] > group["worst"][:4]:
            group["worst"] = worst
    findings = []
    for key, group in groups.items():
        driver_unit, driver_port, receiver_unit, receiver_port = key
        glue = "logic" if "logic" in group["glue"] else "buffers" if "buffers" in group["glue"] else "none"
        kinds = sorted(group["kinds"])
        findings.append({
            "driver": driver_unit, "driver_port": driver_port,
            "receiver": receiver_unit, "receiver_port": receiver_port,
            "pairs": len(group["pairs"]), "bits": len(group["bits"]), "glue": glue,
            "driver_kind": "/".join(sorted({kind for kind, _ in kinds})),
            "receiver_kind": "/".join(sorted({kind for _, kind in kinds})),
            "worst": group["worst"],
            "from": sorted(group["from"]), "to": sorted(group["to"]),
        })
    for finding in findings:
        finding["driver_stamp"], finding["receiver_stamp"], finding["budget"] = budget_state(budgets, finding)
    rank = {"none": 0, "does not hold": 1, "holds": 2}
    findings.sort(key=lambda finding: (rank[finding["budget"]], -finding["worst"][0], finding["driver"],
                                       finding["driver_port"], finding["receiver"], finding["receiver_port"]))
    return findings, tally


def chains_of(paths, classes, units):
    """Port pairs that cross a unit from border to border in one cycle, by
    the feed-through ports of the unit in the middle."""
    onward = defaultdict(list)
    for (instance, module, port, bit), receiver, _, _ in paths:
        receiver_instance, receiver_module, receiver_port, receiver_bit = receiver
        if classes[receiver_module.name][receiver_bit][1] in ("logic", "feed-through"):
            onward[(instance, port)].append((receiver_instance, receiver_module, receiver_port))
    chains = defaultdict(set)
    for (instance, module, port, bit), receiver, _, _ in paths:
        if classes[module.name][bit][1] in ("constant", "unread"):
            continue
        middle_instance, middle_module, middle_in, middle_bit = receiver
        _, kind, _, outputs = classes[middle_module.name][middle_bit]
        if kind != "feed-through":
            continue
        for middle_out in outputs:
            for last_instance, last_module, last_port in onward.get((middle_instance, middle_out), ()):
                key = (unit_of(module.name, units), port, unit_of(middle_module.name, units), middle_in,
                       middle_out, unit_of(last_module.name, units), last_port)
                chains[key].add((instance, middle_instance, last_instance))
    return sorted(chains.items())


def table(rows, header):
    widths = [max(len(str(row[column])) for row in [header] + rows) for column in range(len(header))]
    rule = "  ".join("=" * width for width in widths)
    lines = [rule, "  ".join(str(cell).ljust(width) for cell, width in zip(header, widths)).rstrip(), rule]
    for row in rows:
        lines.append("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip())
    lines.append(rule)
    return lines


def port_list(ports, limit=4):
    if len(ports) <= limit:
        return " ".join(ports)
    return " ".join(ports[:limit]) + f" and {len(ports) - limit} more"


def side(kind, ports, word):
    return f"{kind} {word} {port_list(ports)}" if kind == "feed-through" and ports else kind


def report(args, classes, findings, tally, chains, open_outputs, instance_count, budgets, row_errors):
    unbudgeted = [finding for finding in findings if finding["budget"] == "none"]
    short = [finding for finding in findings if finding["budget"] == "does not hold"]
    directions = [entry[0] for bits in classes.values() for entry in bits.values()]
    lines = [
        f"Border paths of {args.top} between units laid out apart",
        "",
        f"netlist      {args.netlist}",
        f"units        {len(args.units)} in {len(classes)} modules and {instance_count} instances",
        f"port bits    {directions.count('input')} inputs and {directions.count('output')} outputs "
        f"of the unit modules",
        f"border bits  {sum(tally.values())} driver and receiver pairs joined through the top",
    ]
    for (driver_kind, receiver_kind), count in sorted(tally.items()):
        lines.append(f"             {count:7d}  driver {driver_kind}, receiver {receiver_kind}")
    lines += ["", f"Findings: {len(findings)} port pairs with logic on both sides, {len(unbudgeted)} without "
              f"a budget, {len(short)} whose budget does not hold", ""]

    rows = []
    for number, finding in enumerate(findings, 1):
        _, driver_depth, glue_logic, receiver_depth = finding["worst"][:4]
        rows.append([number, finding["driver"], finding["driver_port"], finding["receiver"],
                     finding["receiver_port"], finding["pairs"], finding["bits"], finding["glue"],
                     f"{driver_depth}+{glue_logic}+{receiver_depth}",
                     "-" if finding["driver_stamp"] is None else finding["driver_stamp"],
                     "-" if finding["receiver_stamp"] is None else finding["receiver_stamp"],
                     finding["budget"]])
    header = ["No.", "Driver", "Port", "Receiver", "Port", "Pairs", "Bits", "Glue", "Cells", "Sent", "Used",
              "Budget"]
    lines += table(rows, header) if rows else ["none"]
    lines += ["",
              "Pairs are the instance pairs of the two units and Bits the bits joined. Cells are the",
              "logic cells of the worst bit in the driver, the glue and the receiver, buffers and",
              "inverters not counted. Sent and Used are the stamps of the driver and receiver ports",
              f"in ps. A budget holds when Used is at least Sent, plus {GLUE_ALLOWANCE} ps where the glue",
              "is logic.",
              ""]

    if rows:
        lines.append("Worst bit and sides of each finding")
        lines.append("")
        rows = []
        for number, finding in enumerate(findings, 1):
            worst = finding["worst"]
            rows.append([number, f"{worst[4]}/{worst[5]}", f"{worst[6]}/{worst[7]}",
                         side(finding["driver_kind"], finding["from"], "from"),
                         side(finding["receiver_kind"], finding["to"], "to")])
        lines += table(rows, ["No.", "Driver bit", "Receiver bit", "Driver side", "Receiver side"])
        lines.append("")

    lines.append("Paths through a unit from border to border")
    lines.append("")
    rows = [[first, first_port, middle, f"{middle_in} to {middle_out}", last, last_port, len(triples)]
            for (first, first_port, middle, middle_in, middle_out, last, last_port), triples in chains]
    lines += table(rows, ["Driver", "Port", "Through", "Ports", "Receiver", "Port", "Paths"]) if rows else ["none"]
    lines += ["",
              "Each such path also appears above as a finding at its second border. The ports of the",
              "unit in the middle are joined when any bit of the input reaches any bit of the output.",
              ""]

    lines.append("Unit outputs that nothing reads")
    lines.append("")
    rows = [[unit, port, count] for (unit, port), count in sorted(open_outputs.items())]
    lines += table(rows, ["Unit", "Port", "Bits"]) if rows else ["none"]
    lines.append("")

    # Rows of the SDC
    used = {(finding[unit], finding[port]) for finding in findings
            for unit, port in (("driver", "driver_port"), ("receiver", "receiver_port"))}
    idle = sorted(key for key in budgets if key not in used and key not in row_errors)
    lines.append(f"Border budgets of {args.sdc}: {len(budgets)} rows, {len(used & set(budgets))} at a finding")
    lines.append("")
    lines += [f"error   {error}" for error in row_errors.values()]
    lines += [f"unused  {unit} {port} at {budgets[(unit, port)][0]} ps, at no finding of this build"
              for unit, port in idle]
    if row_errors or idle:
        lines.append("")
    lines.append(f"borders: {len(findings)} findings, {len(unbudgeted)} without a budget, {len(short)} whose "
                 f"budget does not hold, {len(row_errors)} budget rows in error")
    return lines, unbudgeted, short


# ============================================================================
# Main
# ============================================================================


def main():
    parser = argparse.ArgumentParser(description="Border paths between the units of a build")
    parser.add_argument("--netlist", type=Path, required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--laid-out", nargs="+", required=True)
    parser.add_argument("--sdc", type=Path, required=True)
    parser.add_argument("--libs", nargs="+", type=Path, required=True)
    parser.add_argument("--report", type=Path)
    args = parser.parse_args()

    outside = sorted(set(args.units) - set(args.laid_out))
    if outside:
        fail(f"{' '.join(outside)} not laid out, so not a unit of the check")
    budgets = read_budgets(args.sdc)
    cells = read_libraries(args.libs)
    modules = read_netlist(args.netlist)
    if args.top not in modules:
        fail(f"{args.netlist} has no module {args.top}")
    for name in modules:
        if name in cells:
            fail(f"module {name} has the name of a library cell")

    # Port classes of every unit module
    classes = {}
    for name, module in modules.items():
        if name == args.top:
            continue
        if unit_of(name, args.units) is None:
            fail(f"module {name} of the netlist is not a unit of {' '.join(args.units)}")
        classes[name] = classify_unit(Graph(module, cells, modules))
    missing = [unit for unit in args.units if not any(unit_of(name, [unit]) for name in classes)]
    if missing:
        fail(f"the netlist has no module of {', '.join(missing)}")

    # Paths through the top
    top = Graph(modules[args.top], cells, modules)
    for module, instance, _ in top.blocks:
        if module.name not in classes:
            fail(f"{instance} of {args.top} is of module {module.name}, which is no unit")
    placed = {unit_of(module.name, args.units) for module, _, _ in top.blocks}
    if placed != set(args.units):
        fail(f"{args.top} holds no instance of {', '.join(sorted(set(args.units) - placed))}")
    paths, open_outputs = border_paths(top, classes, args.units)
    if not paths:
        fail(f"no path joins two units in {args.top}")

    row_errors = budget_errors(budgets, args.units, args.laid_out, modules, args.sdc)
    findings, tally = findings_of(paths, classes, args.units, budgets)
    chains = chains_of(paths, classes, args.units)
    lines, unbudgeted, short = report(args, classes, findings, tally, chains, open_outputs, len(top.blocks),
                                      budgets, row_errors)
    text = "\n".join(lines) + "\n"
    if args.report:
        args.report.parent.mkdir(parents=True, exist_ok=True)
        args.report.write_text(text)
    sys.stdout.write(text)
    status = 0
    if unbudgeted:
        print(f"error: {len(unbudgeted)} border paths have logic on both sides and no budget", file=sys.stderr)
        status = 1
    if short:
        print(f"error: the budget of {len(short)} border paths does not hold", file=sys.stderr)
        status = 1
    if row_errors:
        print(f"error: {len(row_errors)} border budgets name a unit that is not laid out or a port it lacks",
              file=sys.stderr)
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
