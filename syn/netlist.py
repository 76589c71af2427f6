"""Leaf cells of a synthesized netlist through the hierarchy that synthesis kept"""

import re

MODULE_LINE = re.compile(r"^\s*module\s+(\\\S+|[A-Za-z_][\w$]*)")
INSTANCE_LINE = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")


class NetlistError(Exception):
    pass


def unescape(name):
    return name[1:] if name.startswith("\\") else name


def read_modules(path):
    """Map each module of the netlist to its cell instances, as (type, name) pairs"""
    modules = {}
    current = None
    try:
        with open(path, encoding="utf-8") as netlist_file:
            for line in netlist_file:
                match = MODULE_LINE.match(line)
                if match:
                    current = unescape(match.group(1))
                    modules[current] = []
                    continue
                if line.startswith("endmodule"):
                    current = None
                    continue
                if current is None:
                    continue
                match = INSTANCE_LINE.match(line)
                if match:
                    modules[current].append((unescape(match.group(1)), unescape(match.group(2))))
    except OSError as error:
        raise NetlistError(f"cannot read {path}: {error}") from error
    return modules


def leaf_cells(modules, top):
    """Yield the instance path, type and name of every leaf cell under top

    The path names the chain of kept module instances that holds the cell, and
    is empty for a cell of the top module itself.
    """
    if top not in modules:
        raise NetlistError(f"the netlist has no module {top}")
    stack = [(top, "")]
    while stack:
        module, path = stack.pop()
        for cell_type, name in modules[module]:
            if cell_type in modules:
                stack.append((cell_type, f"{path}.{name}" if path else name))
            else:
                yield path, cell_type, name


def kept_instances(modules, top):
    """Instance paths of the module instances below top"""
    paths = set()
    stack = [(top, "")]
    while stack:
        module, path = stack.pop()
        for cell_type, name in modules[module]:
            if cell_type in modules:
                child = f"{path}.{name}" if path else name
                paths.add(child)
                stack.append((cell_type, child))
    return paths
