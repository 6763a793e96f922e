#!/usr/bin/env python3
import gzip
import re
import sys

CELL_SUFFIX = "_ASAP7_75t_R"

# flops: (clock, data, output, inverted output, reset, set)
FLOPS = {
    "DFFHQx4": ("CLK", "D", "Q", False, None, None),
    "DFFHQNx1": ("CLK", "D", "QN", True, None, None),
    "DFFHQNx2": ("CLK", "D", "QN", True, None, None),
    "DFFHQNx3": ("CLK", "D", "QN", True, None, None),
    "DFFASRHQNx1": ("CLK", "D", "QN", True, "RESETN", "SETN"),
}


def read_lib(path):
    opener = gzip.open if path.endswith(".gz") else open
    with opener(path, "rt") as handle:
        return handle.read()


def parse_cells(text):
    cells = {}
    for match in re.finditer(r"\bcell\s*\(\s*\"?(\w+)\"?\s*\)\s*\{", text):
        name = match.group(1)
        depth = 1
        pos = match.end()
        while depth and pos < len(text):
            if text[pos] == "{":
                depth += 1
            elif text[pos] == "}":
                depth -= 1
            pos += 1
        body = text[match.end():pos]
        pins = []
        for pin in re.finditer(r"\bpin\s*\(\s*\"?(\w+)\"?\s*\)\s*\{", body):
            rest = body[pin.end():]
            direction = re.search(r"direction\s*:\s*(\w+)", rest)
            function = re.search(r"function\s*:\s*\"([^\"]*)\"", rest.split("pin (")[0])
            pins.append((pin.group(1), direction.group(1) if direction else "",
                         function.group(1) if function else None))
        sequential = re.search(r"\b(ff|latch|statetable)\s*\(", body) is not None
        cells[name] = (pins, sequential)
    return cells


def verilog_expression(function):
    expression = function.replace("!", "~").replace("*", "&").replace("+", "|")
    if not re.fullmatch(r"[\w\s()~&|^]+", expression):
        raise ValueError(f"cannot translate function '{function}'")
    if expression.strip() in ("0", "1"):
        return "1'b" + expression.strip()
    return expression


# a flop loads X when its clock, reset or set pin is unknown
def flop_model(name, spec):
    clock, data, output, inverted, reset, preset = spec
    ports = [output, data, clock] + [pin for pin in (reset, preset) if pin]
    lines = [f"module {name} ({', '.join(ports)});",
             f"  output {output};",
             f"  input {', '.join(ports[1:])};",
             "  reg state;"]
    events = [f"posedge {clock}"] + [f"negedge {pin}" for pin in (reset, preset) if pin]
    lines.append(f"  always @({' or '.join(events)}) begin")
    condition = "if"
    if reset:
        lines.append(f"    {condition} ({reset} === 1'b0) state <= 1'b0;")
        condition = "else if"
    if preset:
        lines.append(f"    {condition} ({preset} === 1'b0) state <= 1'b1;")
        condition = "else if"
    controls = [clock] + [pin for pin in (reset, preset) if pin]
    unknown = " || ".join(f"{pin} !== 1'b1" for pin in controls[1:])
    if unknown:
        lines.append(f"    {condition} ({unknown}) state <= 1'bx;")
        condition = "else if"
    lines.append(f"    {condition} ({clock} === 1'b1) state <= {data};")
    lines.append("    else state <= 1'bx;")
    lines.append("  end")
    lines.append(f"  assign {output} = {'~' if inverted else ''}state;")
    lines.append("endmodule")
    return "\n".join(lines)


# Icarus bench that compares each model, renamed, with the platform's model of the cell:
# combinational cells over every input value, flops over a random run of data, clock, reset
# and set changes
def bench(models):
    lines = ["`timescale 1ns / 1ps", "", "module ntw_netlist_cells_tb;", "  integer checked = 0;",
             "  integer errors = 0;", "  integer value;", "  integer step;"]
    stimulus = []
    for model in models:
        header = re.match(r"module (\w+) \(([^)]*)\);", model)
        cell, ports = header.group(1), [pin.strip() for pin in header.group(2).split(",")]
        outputs = [pin.strip() for pin in re.search(r"output ([^;]*);", model).group(1).split(",")]
        inputs = [pin for pin in ports if pin not in outputs]
        width = max(len(inputs), 1)
        lines.append(f"  reg [{width - 1}:0] in_{cell} = 0;")
        for pin in outputs:
            lines.append(f"  wire platform_{cell}_{pin};")
            lines.append(f"  wire model_{cell}_{pin};")
        for kind in ("platform", "model"):
            connections = [f".{pin}({kind}_{cell}_{pin})" for pin in outputs]
            connections += [f".{pin}(in_{cell}[{index}])" for index, pin in enumerate(inputs)]
            prefix = "" if kind == "platform" else "model_"
            lines.append(f"  {prefix}{cell} u_{kind}_{cell} ({', '.join(connections)});")
        compare = []
        for pin in outputs:
            compare.append(f"      checked = checked + 1;")
            compare.append(f"      if (platform_{cell}_{pin} !== model_{cell}_{pin}) begin")
            compare.append(f"        errors = errors + 1;")
            compare.append(f"        $display(\"ERROR {cell} {pin} inputs %b platform %b model %b\",")
            compare.append(f"                 in_{cell}, platform_{cell}_{pin}, model_{cell}_{pin});")
            compare.append(f"      end")
        base = cell[: -len(CELL_SUFFIX)]
        if base in FLOPS:
            clock, data, _, _, reset, preset = FLOPS[base]
            controls = [pin for pin in (reset, preset) if pin]
            stimulus.append(f"    in_{cell} = {{{width}{{1'b1}}}};")
            for pin in [clock, data]:
                stimulus.append(f"    in_{cell}[{inputs.index(pin)}] = 1'b0;")
            if reset:
                stimulus.append(f"    #1 in_{cell}[{inputs.index(reset)}] = 1'b0;")
                stimulus.append(f"    #1 in_{cell}[{inputs.index(reset)}] = 1'b1;")
            stimulus.append(f"    #1 in_{cell}[{inputs.index(clock)}] = 1'b1;")
            stimulus.append(f"    #1 in_{cell}[{inputs.index(clock)}] = 1'b0;")
            stimulus.append(f"    for (step = 0; step < 2000; step = step + 1) begin")
            stimulus.append(f"      value = $urandom % {2 + len(controls)};")
            stimulus.append(f"      if (value == 0) in_{cell}[{inputs.index(data)}] = $urandom;")
            stimulus.append(f"      if (value == 1) begin")
            stimulus.append(f"        #1 in_{cell}[{inputs.index(clock)}] = 1'b1;")
            stimulus.append(f"        #1 in_{cell}[{inputs.index(clock)}] = 1'b0;")
            stimulus.append(f"      end")
            for index, pin in enumerate(controls):
                stimulus.append(f"      if (value == {2 + index}) begin")
                stimulus.append(f"        #1 in_{cell}[{inputs.index(pin)}] = 1'b0;")
                stimulus.append(f"        #1 in_{cell}[{inputs.index(pin)}] = 1'b1;")
                stimulus.append(f"      end")
            stimulus.append(f"      #1;")
        else:
            stimulus.append(f"    for (value = 0; value < {1 << len(inputs)}; value = value + 1) begin")
            stimulus.append(f"      in_{cell} = value;")
            stimulus.append(f"      #1;")
        stimulus += compare
        stimulus.append(f"    end")
    lines.append("  initial begin")
    lines += stimulus
    lines.append("    $display(\"cell checks %0d, mismatches %0d\", checked, errors);")
    lines.append("    if (errors == 0 && checked > 0) $display(\"CELLS PASSED\");")
    lines.append("    else $display(\"CELLS FAILED\");")
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("endmodule")
    renamed = [re.sub(r"^module (\w+)", r"module model_\1", model) for model in models]
    return "`timescale 1ns / 1ps\n\n" + "\n\n".join(renamed) + "\n\n" + "\n".join(lines) + "\n"


# The netlist with every standard cell replaced by its function in place, so that the
# simulator holds no scope per cell. The flops of one clock, reset and set share one register
# vector and one process, fed through one data vector, because Icarus searches the events and
# signals of a scope in lists.
def inline(netlist, output, functions):
    instance = re.compile(r"^  (\w+" + CELL_SUFFIX + r") (\S+(?: )?) \($")
    connection = re.compile(r"^    \.(\w+)\((.*)\),?$")
    groups = {}
    text_out = []
    first_cell = None
    with open(netlist) as source:
        lines = iter(source)
        for line in lines:
            # attributes would stand before assignments, where Icarus does not take them
            if re.match(r"^\s*\(\*.*\*\)\s*$", line):
                continue
            match = instance.match(line.rstrip("\n"))
            if not match:
                if line.startswith("endmodule"):
                    for number, ((clock, reset, preset), loads) in enumerate(groups.items()):
                        write_process(text_out, number, clock, reset, preset, loads)
                text_out.append(line)
                continue
            if first_cell is None:
                first_cell = len(text_out)
            cell = match.group(1)
            pins = {}
            for body in lines:
                if body.strip() == ");":
                    break
                pin = connection.match(body.rstrip("\n"))
                if not pin:
                    raise ValueError(f"cannot read connection '{body.strip()}' of {cell}")
                pins[pin.group(1)] = pin.group(2)
            base = cell[: -len(CELL_SUFFIX)]

            def net(pin):
                return f" {pins[pin]} " if pin in pins else " 1'bx "

            if base in FLOPS:
                clock, data, out, inverted, reset, preset = FLOPS[base]
                key = (net(clock), net(reset) if reset else None, net(preset) if preset else None)
                if key not in groups:
                    groups[key] = []
                number = list(groups).index(key)
                bit = len(groups[key])
                groups[key].append(net(data))
                if out in pins:
                    text_out.append(f"  assign {pins[out]} = {'~' if inverted else ''}"
                                    f"flop_state_{number}[{bit}];\n")
                continue
            if cell not in functions:
                raise ValueError(f"no function for {cell}")
            for out, expression in functions[cell].items():
                if out not in pins:
                    continue
                text = re.sub(r"\b([A-Za-z_]\w*)\b",
                              lambda word: net(word.group(1)) if word.group(1) != "b0"
                              and word.group(1) != "b1" else word.group(1), expression)
                text_out.append(f"  assign {pins[out]} = {text};\n")
    declarations = []
    for number, loads in enumerate(groups.values()):
        declarations.append(f"  reg [{len(loads) - 1}:0] flop_state_{number};\n")
        declarations.append(f"  wire [{len(loads) - 1}:0] flop_data_{number};\n")
    text_out[first_cell:first_cell] = declarations
    with open(output, "w") as target:
        target.writelines(text_out)


# one process for the flops of a clock, reset and set, with the branches of flop_model
def write_process(text_out, number, clock, reset, preset, loads):
    state = f"flop_state_{number}"
    data = ",\n    ".join(reversed(loads))
    text_out.append(f"  assign flop_data_{number} = {{\n    {data}}};\n")
    events = [f"posedge{clock}"] + [f"negedge{pin}" for pin in (reset, preset) if pin]
    text_out.append(f"  always @({' or '.join(events)})\n")
    condition = "if"
    if reset:
        text_out.append(f"    {condition} ({reset}=== 1'b0) {state} <= '0;\n")
        condition = "else if"
    if preset:
        text_out.append(f"    {condition} ({preset}=== 1'b0) {state} <= '1;\n")
        condition = "else if"
    unknown = " || ".join(f"{pin}!== 1'b1" for pin in (reset, preset) if pin)
    if unknown:
        text_out.append(f"    {condition} ({unknown}) {state} <= 'x;\n")
        condition = "else if"
    text_out.append(f"    {condition} ({clock}=== 1'b1) {state} <= flop_data_{number};\n")
    text_out.append(f"    else {state} <= 'x;\n")


def main():
    arguments = sys.argv[1:]
    bench_path = None
    inline_path = None
    while len(arguments) > 1 and arguments[0] in ("--bench", "--inline"):
        if arguments[0] == "--bench":
            bench_path = arguments[1]
        else:
            inline_path = arguments[1]
        arguments = arguments[2:]
    if len(arguments) < 3:
        sys.exit("usage: ntw_netlist_cells.py [--bench BENCH] [--inline NETLIST] OUTPUT NETLIST LIBERTY...")
    output, netlist, libs = arguments[0], arguments[1], arguments[2:]
    with open(netlist) as handle:
        used = sorted(set(re.findall(r"^\s*(\w+" + CELL_SUFFIX + r")\s", handle.read(), re.M)))
    cells = {}
    for lib in libs:
        cells.update(parse_cells(read_lib(lib)))

    models = []
    missing = []
    functions = {}
    for cell in used:
        base = cell[: -len(CELL_SUFFIX)]
        if base in FLOPS:
            models.append(flop_model(cell, FLOPS[base]))
            continue
        if cell not in cells or cells[cell][1]:
            missing.append(cell)
            continue
        pins = cells[cell][0]
        outputs = [(pin, function) for pin, direction, function in pins if direction == "output"]
        inputs = [pin for pin, direction, _ in pins if direction == "input"]
        if not outputs or any(function is None for _, function in outputs):
            missing.append(cell)
            continue
        lines = [f"module {cell} ({', '.join([pin for pin, _ in outputs] + inputs)});"]
        lines.append(f"  output {', '.join(pin for pin, _ in outputs)};")
        if inputs:
            lines.append(f"  input {', '.join(inputs)};")
        functions[cell] = {}
        for pin, function in outputs:
            lines.append(f"  assign {pin} = {verilog_expression(function)};")
            functions[cell][pin] = verilog_expression(function)
        lines.append("endmodule")
        models.append("\n".join(lines))

    # a cell without a model would elaborate as an unknown module, so it stops the run
    if missing:
        sys.exit(f"no model for {len(missing)} cells: {' '.join(missing)}")
    with open(output, "w") as handle:
        handle.write("`timescale 1ns / 1ps\n\n" + "\n\n".join(models) + "\n")
    if inline_path:
        inline(netlist, inline_path, functions)
    if bench_path:
        with open(bench_path, "w") as handle:
            handle.write(bench(models))
    print(f"{len(models)} cell models for {netlist}")


if __name__ == "__main__":
    main()
