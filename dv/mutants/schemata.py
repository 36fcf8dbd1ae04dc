#!/usr/bin/env python3
import re
import sys
from pathlib import Path

PORT = re.compile(r"^\s*(input|output|inout)\s+(?:(?:wire|reg|logic)\s+)?(signed\s+)?(\[[^\]]*\]\s*)?(\w+)\s*,?\s*(//.*)?$")
PARAM = re.compile(r"^\s*parameter\b.*?\b(\w+)\s*=")
BODY_PORT = re.compile(r"^\s*(input|output|inout)\s+(?:(?:wire|reg|logic)\s+)?(signed\s+)?(\[[^\]]*\]\s*)?(\w+)\s*;\s*$")
DECLARATION = re.compile(r"^  (?:wire|reg|logic)\s+(signed\s+)?(\[[^\]]*\]\s*)?(\w+)\s*((?:\[[^\]]*\]\s*)*)(/\*\s*verilator\s+public\w*\s*\*/)?")
HIERARCHICAL = re.compile(r"(?<=\w)\.([A-Za-z_]\w*)\b")


def strip_indent(text):
    return text.lstrip(" \t")


def locate(lines, number, old, new):
    """Index of the row's line and the new text, following a moved line as the runner does."""
    if 0 < number <= len(lines) and lines[number - 1] == old:
        return number - 1, new
    hits = [index for index, text in enumerate(lines) if text == old]
    if len(hits) == 1:
        return hits[0], new
    if not hits:
        hits = [index for index, text in enumerate(lines) if strip_indent(text) == strip_indent(old)]
        if len(hits) == 1:
            found = lines[hits[0]]
            return hits[0], found[: len(found) - len(strip_indent(found))] + strip_indent(new)
    return None


def module_span(lines, index):
    start = max(i for i in range(index + 1) if re.match(r"^module\s+\w+", lines[i]))
    end = min(i for i in range(index, len(lines)) if re.match(r"^endmodule\b", lines[i]))
    name = re.match(r"^module\s+(\w+)", lines[start]).group(1)
    return name, start, end


def parse_header(lines, start, end):
    """Parameters and ports, from an ANSI header or from the body's declarations of a plain one."""
    header_end = next(i for i in range(start, end) if re.match(r"^\);", lines[i]))
    params, ports, names = [], [], []
    for text in lines[start + 1 : header_end]:
        code = text.split("//")[0]
        if re.search(r"\bparameter\b", code):
            match = PARAM.match(code)
            if not match:
                raise ValueError(f"parameter line not parsed: {text.strip()}")
            params.append(match.group(1))
        elif re.search(r"\b(input|output|inout)\b", code):
            match = PORT.match(code)
            if not match:
                raise ValueError(f"port line not parsed: {text.strip()}")
            ports.append(port_entry(match))
        elif re.match(r"^\s*\w+\s*,?\s*$", code):
            names.append(code.strip(" \t,"))
    declared, inside = [], False
    if names:
        for text in lines[header_end + 1 : end]:
            code = text.split("//")[0]
            if re.match(r"^\s*(function|task)\b", code):
                inside = True
            elif re.match(r"^\s*(endfunction|endtask)\b", code):
                inside = False
            if inside:
                continue
            if re.match(r"^\s*parameter\b", code):
                raise ValueError("body parameters are not handled")
            if re.match(r"^\s*(input|output|inout)\b", code):
                match = BODY_PORT.match(code)
                if not match:
                    raise ValueError(f"port declaration not parsed: {text.strip()}")
                ports.append(port_entry(match))
                declared.append(match.group(4))
        if sorted(declared) != sorted(names):
            raise ValueError("port names and declarations differ")
    if not ports:
        raise ValueError("no ports found")
    return header_end, params, ports, bool(names)


def port_entry(match):
    direction, signed, width, name = match.group(1, 2, 3, 4)
    if direction == "inout":
        raise ValueError(f"inout port {name} cannot be selected")
    return direction, (signed or "") + (width or ""), name


def preamble(body):
    """Include lines and module-level localparams, which the selector's declarations may need."""
    out, inside = [], False
    for text in body:
        if re.match(r"^\s*`include\b", text):
            out.append(text)
        elif re.match(r"^  localparam\b", text) or inside:
            out.append(text)
            inside = ";" not in text.split("//")[0]
    return out


def sources(tree):
    return sorted(list(tree.glob("rtl/**/*.sv")) + list(tree.glob("rtl/**/*.v")) + list(tree.glob("dv/**/*.sv"))
                  + list(tree.glob("dv/**/*.v")))


def mirrors(body, ports, referenced):
    """Module-level signals that a checker or testbench reads through the hierarchy or by a public pragma."""
    port_names = {port for _direction, _width, port in ports}
    found = []
    for text in body:
        match = DECLARATION.match(text)
        if match and match.group(3) not in port_names and (match.group(5) or match.group(3) in referenced):
            found.append(match.groups())
    return found


# The selector holds the base and one copy per row, and takes its outputs from the copy that
# +bgn_mutant=<id> names, or from the base when the plusarg names none of them. The copies that
# are not selected see every input at zero, so they sit in reset with no clock and their bound
# checkers stay quiet.
def selector(name, header, params, ports, plain, extra, mirrored, ids):
    out = []
    for text in header:
        text = re.sub(r"\boutput\s+(reg|logic)\b", "output wire", text)
        out.append(text.replace(f"module {name}__base", f"module {name}", 1))
    if plain or mirrored:
        out += extra
    if plain:
        out += [f"  {direction} wire {width}{port};" for direction, width, port in ports]
    out.append("")
    out.append("  // MUTANT SELECTION")
    out.append("  string mutant_name;")
    for mutant in ids:
        out.append(f"  reg    mutant_{mutant};")
    out.append("")
    out.append("  initial begin")
    out.append('    mutant_name = "";')
    out.append('    if (!$value$plusargs("bgn_mutant=%s", mutant_name)) mutant_name = "";')
    for mutant in ids:
        out.append(f'    mutant_{mutant} = mutant_name == "{mutant}";')
    out.append("  end")
    out.append("")
    out.append(f"  wire mutant_base = !({' || '.join('mutant_' + m for m in ids)});")
    out.append("")
    copies = ["base"] + ids
    out.append("  // COPIES")
    for copy in copies:
        for direction, width, port in ports:
            if direction == "output":
                out.append(f"  wire {width}{port}__{copy};")
    for copy in copies:
        out.append("")
        binding = f" #(\n" + ",\n".join(f"      .{p}({p})" for p in params) + "\n  )" if params else ""
        out.append(f"  {name}__{copy}{binding} u_{copy} (")
        connections = []
        for direction, width, port in ports:
            if direction == "input":
                connections.append(f"      .{port}(mutant_{copy} ? {port} : '0)")
            else:
                connections.append(f"      .{port}({port}__{copy})")
        out.append(",\n".join(connections))
        out.append("  );")
    out.append("")
    out.append("  // OUTPUTS")
    for direction, width, port in ports:
        if direction == "output":
            chain = "".join(f"mutant_{m} ? {port}__{m} : " for m in ids)
            out.append(f"  assign {port} = {chain}{port}__base;")
    for signed, width, signal, dims, pragma in mirrored:
        chain = "".join(f"mutant_{m} ? u_{m}.{signal} : " for m in ids)
        out.append(f"  wire {signed or ''}{width or ''}{signal}{' ' + dims.strip() if dims else ''}{' ' + pragma if pragma else ''};")
        out.append(f"  assign {signal} = {chain}u_base.{signal};")
    out.append("")
    out.append("endmodule")
    return out


def repeat_binds(tree, name, copies):
    pattern = re.compile(rf"^(\s*)bind\s+{name}\b", re.M)
    for path in sources(tree):
        text = path.read_text()
        if not pattern.search(text):
            continue
        pieces, position = [], 0
        for match in pattern.finditer(text):
            depth, end = 0, match.end()
            while end < len(text):
                if text[end] == "(":
                    depth += 1
                elif text[end] == ")":
                    depth -= 1
                elif text[end] == ";" and depth == 0:
                    break
                end += 1
            statement = text[match.start() : end + 1]
            pieces.append(text[position : match.start()])
            pieces.append("\n".join(re.sub(rf"\bbind\s+{name}\b", f"bind {name}__{copy}", statement, count=1) for copy in copies))
            position = end + 1
        pieces.append(text[position:])
        path.write_text("".join(pieces))


# usage: schemata.py [--plain] TREE ROW_FILE, with table rows in ROW_FILE. Prints "<id> applied
# <line>" or "<id> gone" for each row, and fails on a module it cannot parse. With --plain each
# row's line is replaced where it stands, for a copy of the tree that holds one row only.
def main():
    plain_rows = sys.argv[1:2] == ["--plain"]
    arguments = sys.argv[2:] if plain_rows else sys.argv[1:]
    if len(arguments) != 2:
        sys.exit("usage: schemata.py [--plain] TREE ROW_FILE")
    tree, rows = Path(arguments[0]), Path(arguments[1])
    by_module = {}
    for row in rows.read_text().splitlines():
        mutant, _unit, file, number, _kind, _op, old, new = row.split("\t")[:8]
        path = tree / file
        lines = path.read_text().split("\n")
        found = locate(lines, int(number), old, new)
        if found is None:
            print(f"{mutant} gone")
            continue
        index, text = found
        print(f"{mutant} applied {index + 1}")
        if plain_rows:
            lines[index] = text
            path.write_text("\n".join(lines))
            continue
        name, _start, _end = module_span(lines, index)
        by_module.setdefault((file, name), []).append((mutant, index, text))

    files = [file for file, _name in by_module]
    if len(files) != len(set(files)):
        raise ValueError("rows in two modules of one file")
    referenced = set()
    for path in sources(tree):
        referenced.update(HIERARCHICAL.findall(path.read_text()))
    for (file, name), mutants in by_module.items():
        path = tree / file
        lines = path.read_text().split("\n")
        _name, start, end = module_span(lines, mutants[0][1])
        header_end, params, ports, plain = parse_header(lines, start, end)
        body = lines[start : end + 1]
        mirrored = mirrors(body, ports, referenced)
        base = [body[0].replace(f"module {name}", f"module {name}__base", 1)] + body[1:]
        copies = []
        for mutant, index, text in mutants:
            copy = list(body)
            copy[0] = copy[0].replace(f"module {name}", f"module {name}__{mutant}", 1)
            copy[index - start] = text
            copies += [""] + copy
        ids = [mutant for mutant, _index, _text in mutants]
        header = base[: header_end - start + 1]
        lines[start : end + 1] = base + copies + [""] + selector(name, header, params, ports, plain, preamble(body), mirrored, ids)
        path.write_text("\n".join(lines))
        repeat_binds(tree, name, ["base"] + ids)


if __name__ == "__main__":
    try:
        main()
    except (ValueError, OSError) as error:
        sys.exit(f"schemata: {error}")
