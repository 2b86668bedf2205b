#!/usr/bin/env python3
"""Writes the stand-ins and boxes of a unit that is checked by its parts.

    python3 dv/eq/standins.py OUT_DIR "RUN MODULE [NAME=VALUE ..]" ..

Every argument after OUT_DIR is one part run: its name, the part's module and the parameters that
the unit gives it. The parameters and ports are read from rtl/MODULE.sv. OUT_DIR/RUN_box.sv gets a
module without logic whose ports are those of the part under the run's parameters, and
OUT_DIR/MODULE.sv a stand-in with the part's parameters and ports, which connects every port by
name to the box of the run whose parameters it is given and stops the elaboration for any other.
"""

import pathlib
import re
import sys

OPEN = "([{"
CLOSE = ")]}"


def fail(message):
    sys.exit(f"standins.py: {message}")


def closing(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] in OPEN:
            depth += 1
        elif text[index] in CLOSE:
            depth -= 1
            if depth == 0:
                return index
    fail("unbalanced brackets")


def split_top(text):
    items, depth, start = [], 0, 0
    for index, char in enumerate(text):
        depth += (char in OPEN) - (char in CLOSE)
        if char == "," and depth == 0:
            items.append(text[start:index])
            start = index + 1
    items.append(text[start:])
    return [" ".join(item.split()) for item in items if item.strip()]


def read_header(module):
    path = pathlib.Path(f"rtl/{module}.sv")
    text = re.sub(r"//[^\n]*|/\*.*?\*/", "", path.read_text(), flags=re.S)
    found = re.search(rf"\bmodule\s+{module}\b", text)
    if not found:
        fail(f"no module {module} in {path}")
    imports = re.findall(r"\bimport\s+[\w:*\s,]+;", text[: found.start()])
    position = found.end()
    while True:
        step = re.match(r"\s*(import\s+[\w:*\s,]+;)", text[position:])
        if not step:
            break
        imports.append(step.group(1))
        position += step.end()

    # PARAMETERS
    params = []
    step = re.match(r"\s*#\s*\(", text[position:])
    if step:
        start = position + step.end() - 1
        end = closing(text, start)
        kind, kind_type = "parameter", ""
        for item in split_top(text[start + 1 : end]):
            parsed = re.fullmatch(r"(?:(parameter|localparam)\s+)?(.*?)\s*(\w+)\s*=(?!=)\s*(.+)", item)
            if not parsed:
                fail(f"{module}: cannot read the parameter '{item}'")
            if parsed.group(1):
                kind, kind_type = parsed.group(1), parsed.group(2)
            elif parsed.group(2):
                kind_type = parsed.group(2)
            params.append((kind, kind_type or "", parsed.group(3), parsed.group(4)))
        position = end + 1

    # PORTS
    step = re.match(r"\s*\(", text[position:])
    if not step:
        fail(f"{module}: no port list")
    start = position + step.end() - 1
    ports, direction, port_type = [], None, ""
    for item in split_top(text[start + 1 : closing(text, start)]):
        parsed = re.fullmatch(r"(?:(input|output|inout)\b\s*)?(.*?)\s*(\w+)\s*((?:\[[^\]]*\]\s*)*)", item)
        if not parsed or not (parsed.group(1) or direction):
            fail(f"{module}: cannot read the port '{item}'")
        if parsed.group(1):
            direction, port_type = parsed.group(1), parsed.group(2)
        elif parsed.group(2):
            port_type = parsed.group(2)
        ports.append((direction, port_type, parsed.group(3), parsed.group(4).replace(" ", "")))
    return imports, params, ports


def substitute(text, values, types):
    for _ in range(len(values) + 1):
        changed = re.sub(
            r"(?<![\w:$.])(\w+)\b(?!\s*::)",
            lambda word: types.get(word[1]) or (f"({values[word[1]]})" if word[1] in values else word[1]),
            text,
        )
        if changed == text:
            return text
        text = changed
    fail(f"parameters that refer to each other in '{text}'")


def declare(direction, port_type, name, unpacked):
    return " ".join(part for part in (direction, port_type, name + unpacked) if part)


def module_text(name, imports, params, ports, body, first_line):
    lines = [first_line, f"module {name}"] + [f"  {line}" for line in imports]
    if params:
        lines += ["#("] + [f"    {line}," for line in params]
        lines[-1] = lines[-1][:-1]
        lines += [") ("]
    else:
        lines += ["("]
    lines += [f"    {declare(*port)}," for port in ports]
    lines[-1] = lines[-1][:-1]
    lines += [");", *body, "endmodule", ""]
    return "\n".join(lines)


def generate(module, runs):
    imports, params, ports = read_header(module)
    free = [(name, kind_type) for kind, kind_type, name, _ in params if kind == "parameter"]
    files = {}
    branches = []
    for run, given in runs:
        for name in given:
            if name not in dict(free):
                fail(f"{run}: {module} has no parameter {name}")
        values = {name: given.get(name, value) for _, _, name, value in params}
        types = {name: values[name] for _, kind_type, name, _ in params if kind_type == "type"}
        box_ports = [
            (direction, substitute(port_type, values, types), name, substitute(unpacked, values, types))
            for direction, port_type, name, unpacked in ports
        ]
        box = f"{run}_box"
        files[f"{box}.sv"] = module_text(
            box, imports, [], box_ports, [], f"// Pins of {module} in the part run {run}, written by dv/eq/standins.py."
        )
        test = [
            f"type({name}) == type({values[name]})" if kind_type == "type" else f"{name} == ({values[name]})"
            for name, kind_type in free
        ]
        if any(test == other for _, other in branches):
            fail(f"{run}: another run of {module} has the same parameters")
        branches.append((run, test))

    # STAND-IN
    connections = [f"        .{name}({name})," for _, _, name, _ in ports]
    connections[-1] = connections[-1][:-1]
    if not free:
        body = [f"  {branches[0][0]}_box u_box (", *[line[4:] for line in connections], "  );"]
    else:
        body = []
        for index, (run, test) in enumerate(branches):
            condition = " &&\n      ".join(test)
            body += [f"  {'end else ' if index else ''}if ({condition}) begin : g_{run}",
                     f"    {run}_box u_box (", *connections, "    );"]
        body += ["  end else begin : g_no_run", f'    $error("{module}: no part run has these parameters");', "  end"]
    declared = [f"{kind} {kind_type} {name} = {value}".replace("  ", " ") for kind, kind_type, name, value in params]
    files[f"{module}.sv"] = module_text(
        module, imports, declared, ports, ["", "  // BOXES", *body, ""],
        f"// Stand-in for {module} in the check by parts, written by dv/eq/standins.py.",
    )
    return files


def main():
    if len(sys.argv) < 3:
        fail('usage: standins.py OUT_DIR "RUN MODULE [NAME=VALUE ..]" ..')
    out_dir = pathlib.Path(sys.argv[1])
    modules = {}
    for argument in sys.argv[2:]:
        words = argument.split()
        if len(words) < 2 or not all("=" in word for word in words[2:]):
            fail(f"cannot read the run '{argument}'")
        modules.setdefault(words[1], []).append((words[0], dict(word.split("=", 1) for word in words[2:])))
    files = {}
    for module, runs in modules.items():
        files.update(generate(module, runs))

    # OUTPUT
    out_dir.mkdir(parents=True, exist_ok=True)
    for old in out_dir.glob("*.sv"):
        if old.name not in files:
            old.unlink()
    for name, text in files.items():
        (out_dir / name).write_text(text)


if __name__ == "__main__":
    main()
