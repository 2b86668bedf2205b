#!/usr/bin/env python3
"""Writes the stand-ins and boxes of dv/eq, and parts.mk, from the ports of the RTL parts.

Run from the top of the repository (python3 dv/eq/standins.py), then format the files with
verible-verilog-format --inplace --port_declarations_alignment=align
--formal_parameters_alignment=align dv/eq/*.sv.
"""

import pathlib
import re

# Each part has a phrase for the first lines (with {} for a channel number) and one box for each set of parameters that its unit
# gives it, picked by CHAN where there are several. Parameters not named keep their defaults.
PARTS = {
    "wt_ord_queue": ("queue side of the order unit", [("wt_ord_queue", {})]),
    "wt_ord_stream": ("stream side of the order unit", [("wt_ord_stream", {})]),
    "wt_ord_unret": ("verdict side of the order unit", [("wt_ord_unret", {})]),
    "wt_dma_regs": ("registers of the DMA unit", [("wt_dma_regs", {})]),
    "wt_dma_msix": ("MSI-X block of the DMA unit", [("wt_dma_msix", {})]),
    "wt_dma_engine": ("engine of the DMA unit", [("wt_dma_engine", {})]),
    "wt_dma_h2c": (
        "H2C channel{} of the DMA unit",
        [
            ("wt_dma_h2c0", {"out_t": "wt_stream_t", "CHAN": "0", "FIFO_WORDS": "128"}),
            ("wt_dma_h2c1", {"CHAN": "1"}),
            ("wt_dma_h2c2", {"CHAN": "2"}),
            ("wt_dma_h2c3", {"CHAN": "3"}),
        ],
    ),
    "wt_dma_c2h": (
        "C2H channel{} of the DMA unit",
        [
            ("wt_dma_c2h0", {"in_t": "wt_stream_t", "CHAN": "0"}),
            ("wt_dma_c2h1", {"in_t": "wt_stream_t", "CHAN": "1"}),
            ("wt_dma_c2h2", {"CHAN": "2"}),
            ("wt_dma_c2h3", {"CHAN": "3"}),
        ],
    ),
}


def read_header(part):
    text = pathlib.Path(f"rtl/{part}.sv").read_text()
    text = re.sub(r"//.*|/\*.*?\*/", "", text[text.index(f"module {part}"):])
    head, rest = text.split(") (", 1)
    imports = re.findall(r"import \w+::\*;", head)
    params = [
        (kind, kind_type.strip(), name, value.strip())
        for kind, kind_type, name, value in re.findall(
            r"(parameter|localparam)\s+(type|[\w ]+?)\s*(\w+)\s*=\s*([^,\n]+)", head
        )
    ]
    ports = [" ".join(port.split()) for port in rest[: rest.index(");")].split(",")]
    return imports, params, ports


def module(name, imports, params, ports):
    lines = [f"module {name}"] + [f"  {line}" for line in imports]
    lines += ["#(", ",\n".join(params), ") ("] if params else ["("]
    lines += [",\n".join(ports), ");"]
    return "\n".join(lines)


def main():
    runs = []
    for part, (phrase, boxes) in PARTS.items():
        imports, params, ports = read_header(part)
        unit = "_".join(part.split("_")[:2])
        declared = [f"{kind} {kind_type} {name} = {value}" for kind, kind_type, name, value in params]
        local = [line for line in declared if line.startswith("localparam")]
        names = [port.split()[-1] for port in ports]
        connections = ",\n".join(f".{name}({name})" for name in names)
        branches = []
        for box, given in boxes:
            values = {name: given.get(name, value) for _, _, name, value in params}
            types = {name: values[name] for _, kind_type, name, _ in params if kind_type == "type"}
            box_ports = [re.sub(r"\w+", lambda word: types.get(word[0], word[0]), port) for port in ports]
            checks = [
                f"type({name}) != type({values[name]})" if name in types else f"{name} != {values[name]}"
                for kind, _, name, _ in params
                if kind == "parameter"
            ]
            indent = " " * (4 if len(boxes) > 1 else 2)
            branch = f"{box}_box u_box (\n{connections}\n);\n"
            if checks:
                condition = f" ||\n{indent}    ".join(checks)
                branch = (
                    f"if ({condition}) begin : g_parameters\n"
                    f'$error("{part}: no box for these parameters");\nend\n\n{branch}'
                )
            branches.append((given.get("CHAN"), branch))
            chan = f" {given['CHAN']}" if "CHAN" in given else ""
            pathlib.Path(f"dv/eq/{box}_box.sv").write_text(
                f"// Pins of {'the ' if not chan else ''}{phrase.format(chan)} as a box.\n"
                f"{module(box + '_box', imports, local, box_ports)}\nendmodule\n"
            )
            run_parameters = [
                f"{name}=wt_pkg::{value}" if name in types else f"{name}={value}"
                for name, value in given.items()
            ]
            runs += [f"EQ_BOXES_{unit} += {box}", f"EQ_TOP_{box} := {part}"]
            if run_parameters:
                runs.append(f"EQ_PARAMS_{box} := {' '.join(run_parameters)}")
        if len(branches) == 1:
            body = branches[0][1]
        else:
            body = "".join(
                f"{'end else ' if index else ''}if (CHAN == {chan}) begin : g_chan{chan}\n{branch}"
                for index, (chan, branch) in enumerate(branches)
            )
            body += f'end else begin : g_none\n$error("{part}: no box for channel %0d", CHAN);\nend\n'
        pathlib.Path(f"dv/eq/{part}.sv").write_text(
            f"// Stand-in for the {phrase.format('')}, whose pins go to a box.\n"
            f"{module(part, imports, declared, ports)}\n\n// BOXES\n{body}\nendmodule\n"
        )
        runs.append(f"EQ_STANDINS_{unit} += {part}")
    pathlib.Path("dv/eq/parts.mk").write_text(
        "# Part runs of the units that are checked by their parts, written by dv/eq/standins.py.\n"
        + "\n".join(runs)
        + "\n"
    )


if __name__ == "__main__":
    main()
