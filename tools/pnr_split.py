#!/usr/bin/env python3
# =============================================================================
# pnr_split.py : netlist split at the kept modules
# =============================================================================

import re
import sys
from pathlib import Path

MODULE_HEAD = re.compile(r"^module\s+(\S+?)\s*\(", re.M)

# Variants of a module built in place: name$1, name$2, ..
VARIANT = r"(?:\$\d+)?"


def read_modules(path):
    text = path.read_text()
    modules = []
    for head in MODULE_HEAD.finditer(text):
        end = text.find("endmodule", head.start())
        if end < 0:
            raise ValueError(f"{path}: module {head.group(1)} has no end")
        modules.append((head.group(1), text[head.start():end + len("endmodule")] + "\n"))
    if not modules:
        raise ValueError(f"{path}: no module found")
    return modules


def kept_module_of(name, kept):
    for module in kept:
        if re.fullmatch(re.escape(module) + VARIANT, name):
            return module
        # A copy by parameters would need a reference of its own
        if re.match(re.escape(module) + r"(?:\$|__)", name):
            raise ValueError(f"{name} is a copy of {module} that is not proved")
    return None


def main(argv):
    if len(argv) < 4:
        print("usage: pnr_split.py NETLIST OUT_DIR MODULE ...", file=sys.stderr)
        return 2
    netlist = Path(argv[1])
    out_dir = Path(argv[2])
    kept = argv[3:]

    try:
        modules = read_modules(netlist)
    except (OSError, ValueError) as error:
        print(f"pnr_split.py: {error}", file=sys.stderr)
        return 1

    # Each variant goes to its own file under the name of the text, so that
    # it is proved against that module alone
    rest = []
    variants = {module: [] for module in kept}
    for name, body in modules:
        try:
            module = kept_module_of(name, kept)
        except ValueError as error:
            print(f"pnr_split.py: {netlist}: {error}", file=sys.stderr)
            return 1
        if module is None:
            rest.append(body)
            continue
        index = len(variants[module])
        variants[module].append(name)
        folder = out_dir / module
        folder.mkdir(parents=True, exist_ok=True)
        body = re.sub(r"^module\s+" + re.escape(name) + r"\s*\(", f"module {module}(", body, count=1)
        (folder / f"net{index}.v").write_text(body)

    missing = [module for module in kept if not variants[module]]
    if missing:
        print(f"pnr_split.py: {netlist} does not keep {' '.join(missing)}", file=sys.stderr)
        return 1

    # The rest instantiates every variant under the name of the text, which
    # the proof of the unit takes as a black box
    text = "".join(rest)
    instances = 0
    for module in kept:
        pattern = re.compile(r"^(\s*)" + re.escape(module) + VARIANT + r"(\s+\S)", re.M)
        text, count = pattern.subn(lambda match: match.group(1) + module + match.group(2), text)
        instances += count
    if instances == 0:
        print(f"pnr_split.py: {netlist} has no instance of a kept module", file=sys.stderr)
        return 1
    (out_dir / "top").mkdir(parents=True, exist_ok=True)
    (out_dir / "top" / "net.v").write_text(text)

    for module in kept:
        print(module, len(variants[module]))
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
