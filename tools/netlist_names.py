"""Names, modules, instances and box comments of a synthesized netlist."""

import re

NAME = r"(?:\\\S+|[A-Za-z_][A-Za-z0-9_$]*)"
MODULE_RE = re.compile(r"^\s*module\s+(" + NAME + r")\s*[(;#]?")
INSTANCE_RE = re.compile(r"^\s*(" + NAME + r")\s+(" + NAME + r")\s*\(")
BOX_COMMENT_RE = re.compile(r"^// (\S+): (\S+) #\((.*)\)\s*$")
PARAM_RE = re.compile(r"\.(\w+)\(([^()]*)\)")


def plain(name):
    return name[1:] if name.startswith("\\") else name
