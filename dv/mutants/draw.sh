#!/usr/bin/env bash
# =============================================================================
# draw.sh : draw the RTL lines and faults of the mutant table
# =============================================================================
#
# Usage: dv/mutants/draw.sh [--block engine|txw|bfw|ru] [--add N | --list] [TABLE]
#
# Without --add the table is written afresh with 30 rows. With --add N the
# draw continues down the same shuffled list and appends N rows, because rows
# already in a committed table are never redrawn or renumbered. --block picks
# the block whose units are drawn from (the engine by default).
#
# Candidates are statement lines of the block's units, outside assertion blocks,
# declarations, port lists and comments. Each is marked control (handshake,
# state, count, credit, flush, error and reset logic) or data by the names on
# it. One shuffle orders them all. A first pass down that order takes two
# lines of every unit and a second pass fills up to 15 control and 15 data
# lines, at most six of any unit.
#
# The shuffle is seeded with a fixed string, so a re-run over the same RTL
# draws the same lines in the same order. --list prints every candidate line
# with its fault in shuffled order and writes nothing.
#
# Fault rule: the operators below are tried in their listed order, and the
# first one that applies to the line is applied at its first place on the
# line. Only the expression part of a line is mutated, never its target.
#
#    1  ==   to  !=          8  ||   to  &&         15  !x   to  x
#    2  !=   to  ==          9  &    to  |          16  1'b1 to  1'b0
#    3  <=   to  <          10  |    to  &          17  1'b0 to  1'b1
#    4  >=   to  >          11  +    to  -          18  '0   to  '1
#    5  <    to  <=         12  -    to  +          19  N    to  N+1
#    6  >    to  >=         13  a?b:c to a?c:b
#    7  &&   to  ||         14  ~x   to  x
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
add=0
list=0
block=engine
table=$root/dv/mutants/mutants.tsv

while [ $# -gt 0 ]; do
  case $1 in
    --add)  add=$2; shift 2 ;;
    --list) list=1; shift ;;
    --block) block=$2; shift 2 ;;
    *)     table=$1; shift ;;
  esac
done

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

seed="reuss-fhc mutant draw"
commit=$(git -C "$root" rev-parse --short HEAD 2>/dev/null || true)

# =============================================================================
# Candidate lines
# =============================================================================

PYTHONDONTWRITEBYTECODE=1 python3 - "$root" "$block" > "$work/candidates.tsv" <<'EOF'
import re
import sys

root, block = sys.argv[1:3]

engine_units = {
    "ingress":      ["fhc_ingress.sv", "fhc_skid.sv", "fhc_fifo.sv"],
    "prb_exponent": ["fhc_prb_exponent.sv", "fhc_lzc.sv", "fhc_minmax_tree.sv"],
    "bfp_bank":     ["fhc_bfp_bank.sv", "fhc_bfp_lane.sv"],
    "mulaw":        ["fhc_mulaw_enc.sv", "fhc_mulaw_lane.sv"],
    "modcomp":      ["fhc_modcomp.sv", "fhc_modcomp_lane.sv"],
    "inline_check": ["fhc_inline_check.sv", "fhc_bfp_expand.sv", "fhc_mulaw_expand.sv",
                     "fhc_mod_expand.sv", "fhc_energy_sum.sv", "fhc_budget_compare.sv"],
    "select_pack":  ["fhc_select_pack.sv", "fhc_selector.sv", "fhc_packer_core.sv",
                     "fhc_egress_fifo.sv", "fhc_ram_1r1w.sv"],
    "regs":         ["fhc_regs.sv"],
}

txw_units = {
    "txw_timer":   ["fhc_txw_timer.sv", "fhc_sync.sv"],
    "txw_intake":  ["fhc_txw_intake.sv"],
    "txw_queue":   ["fhc_txw_queue.sv"],
    "txw_release": ["fhc_txw_release.sv"],
    "txw_regs":    ["fhc_txw_regs.sv"],
}

bfw_units = {
    "bfw_ingress":    ["fhc_bfw_ingress.sv"],
    "bfw_prb_buffer": ["fhc_bfw_prb_buffer.sv"],
    "bfw_beam_table": ["fhc_bfw_beam_table.sv", "fhc_ram_1rw.sv"],
    "bfw_sequencer":  ["fhc_bfw_sequencer.sv"],
    "bfw_mac":        ["fhc_bfw_mac_array.sv", "fhc_bfw_lane.sv"],
    "bfw_egress":     ["fhc_bfw_egress.sv"],
    "bfw_regs":       ["fhc_bfw_regs.sv"],
}

ru_units = {
    "ru_unpack":   ["fhc_ru_unpack.sv", "fhc_ru_unpack_window.sv"],
    "ru_expand":   ["fhc_ru_expand.sv"],
    "ru_dl_out":   ["fhc_ru_dl_out.sv"],
    "ru_ul_port":  ["fhc_ru_ul_port.sv"],
    "ru_ul_align": ["fhc_ru_ul_align.sv"],
    "ru_ul_sum":   ["fhc_ru_ul_sum.sv"],
    "ru_regs":     ["fhc_ru_regs.sv"],
}

units = {"engine": engine_units, "txw": txw_units, "bfw": bfw_units, "ru": ru_units}[block]

declaration = re.compile(
    r"^(logic|wire|reg|bit|int|integer|genvar|localparam|parameter|typedef|input|output|inout|"
    r"import|module|endmodule|function|endfunction|task|endtask|struct|enum|"
    r"[A-Za-z_]\w*_[te])\b")
control = re.compile(
    r"valid|ready|state|ST_|count_|_count|credit|flush|timeout|enable|err_|rst|reset|pop|push|"
    r"full|empty|busy|ptr|fifo_level|level_sum|room|phase|emit|first|last|sec_start|sec_end|"
    r"join|pending|stall|hold|take|timer|clear|seq|wen|ren|write_en|read_en|irq|evt|tag_|"
    r"head_zero|head_valid|marked|invalid|orphan|prb_end|mod_bad|apb|access|hit_|mapped|wait|"
    r"sticky_|write_cfg|stat_hit")
payload = re.compile(r"data|comps|mant|code|exp|shift|\.beat\b|energy|index|sum\b")
lvalue = r"[A-Za-z_][\w.]*(?:\[[^\]]*\])*"
target = re.compile(r"^(?:[\w', ]+:\s*)?(?:assign\s+)?(" + lvalue + r")\s*(<=|=)(?!=)\s*")
condition = re.compile(r"^(?:end\s+)?(?:else\s+)?if\s*\(")

for unit, files in units.items():
    for name in files:
        path = f"{root}/rtl/{name}"
        lines = open(path).read().splitlines()
        skip_depth = 0
        in_header = False
        in_typedef = False
        in_comment = False
        owner = ""
        for number, raw in enumerate(lines, 1):
            text = raw.split("//")[0].rstrip()
            stripped = text.strip()

            # Block comments and assertion blocks
            if in_comment:
                if "*/" in stripped:
                    in_comment = False
                continue
            if stripped.startswith("/*"):
                in_comment = "*/" not in stripped
                continue
            if stripped.startswith("`ifndef SYNTHESIS"):
                skip_depth = 1
                continue
            if skip_depth:
                if stripped.startswith("`if"):
                    skip_depth += 1
                elif stripped.startswith("`endif"):
                    skip_depth -= 1
                continue
            if stripped.startswith("`"):
                continue

            # Module header and port lists
            if re.match(r"^module\b", stripped):
                in_header = True
            if in_header:
                if stripped.endswith(");"):
                    in_header = False
                continue
            # Type bodies, declarations, instances and elaboration checks
            if in_typedef:
                in_typedef = not (stripped.startswith("}") and stripped.endswith(";"))
                continue
            if stripped.startswith("typedef") and not stripped.endswith(";"):
                in_typedef = True
                continue
            if not stripped or declaration.match(stripped) or stripped.startswith("."):
                continue
            if re.match(r"^(\w+\s*#\s*\(|\)|\}\)|\$)", stripped) or "g_latency_check" in stripped:
                continue
            if re.match(r"^(for|end\w*|begin|else\s*begin|default\s*:?\s*begin|case|unique|always\w*|initial)\b", stripped) \
                    and not condition.match(stripped):
                continue
            if re.match(r"^[\w', ]+:\s*begin$", stripped) or stripped.endswith("begin") and not condition.match(stripped):
                continue

            match = target.match(stripped)
            if match:
                owner = match.group(1)
                label = owner
            elif condition.match(stripped):
                label = stripped
            elif stripped.startswith("return"):
                label = stripped
            else:
                # Continuation of the statement above
                label = owner + " " + stripped
            if match and payload.search(owner):
                kind = "data"
            else:
                kind = "control" if control.search(label) else "data"
            print(f"{unit}\trtl/{name}\t{number}\t{kind}\t{stripped}")
EOF

# =============================================================================
# Shuffle
# =============================================================================

shuf --random-source=<(yes "$seed") "$work/candidates.tsv" > "$work/shuffled.tsv"

# =============================================================================
# Pick and mutate
# =============================================================================

PYTHONDONTWRITEBYTECODE=1 python3 - "$root" "$work/shuffled.tsv" "$table" "$add" "$list" "$commit" "$block" <<'EOF'
import json
import os
import re
import sys

root, shuffled, table = sys.argv[1:4]
add, listing, commit = int(sys.argv[4]), sys.argv[5] == "1", sys.argv[6]
block = sys.argv[7]

TOTAL = 30
PER_CLASS = 15
MIN_PER_UNIT = 2
MAX_PER_UNIT = 6

suites = {
    "fhc_packer_core.sv":   "unit/packer",
    "fhc_egress_fifo.sv":   "unit/packer",
    "fhc_ram_1r1w.sv":      "unit/packer",
    "fhc_bfp_bank.sv":      "unit/prb_exponent",
    "fhc_bfp_lane.sv":      "unit/prb_exponent",
    "fhc_bfw_mac_array.sv": "bfw_top",
}
unit_suite = {
    "bfp_bank":       "unit/prb_exponent",
    "txw_timer":      "txw_unit/timer",
    "txw_intake":     "txw_top",
    "txw_queue":      "txw_unit/queue",
    "txw_release":    "txw_unit/release",
    "txw_regs":       "txw_unit/regs",
    "bfw_ingress":    "bfw_top",
    "bfw_prb_buffer": "bfw_top",
    "bfw_beam_table": "bfw_top",
    "bfw_sequencer":  "bfw_unit/sequencer",
    "bfw_mac":        "bfw_unit/lane",
    "bfw_egress":     "bfw_top",
    "bfw_regs":       "bfw_top",
    "ru_unpack":      "ru_unit/unpack",
    "ru_expand":      "ru_dl",
    "ru_dl_out":      "ru_dl",
    "ru_ul_port":     "ru_unit/align",
    "ru_ul_align":    "ru_unit/align",
    "ru_ul_sum":      "ru_ul",
    "ru_regs":        "ru_regs",
}
# Top-level suites hold several modules, and the random one reaches the
# intake and every applicator unit without a suite of its own
unit_module = {
    "txw_intake":     "test_txw_random",
    "bfw_ingress":    "test_bfw_random",
    "bfw_prb_buffer": "test_bfw_random",
    "bfw_beam_table": "test_bfw_random",
    "bfw_egress":     "test_bfw_random",
    "bfw_regs":       "test_bfw_random",
    "ru_expand":      "test_ru_dl_methods",
    "ru_dl_out":      "test_ru_dl_random",
    "ru_ul_sum":      "test_ru_ul_random",
    "ru_regs":        "test_ru_regs",
}
# The lane suite compiles the lane alone, so lines of the array around it go
# to the random top-level test
file_module = {"fhc_bfw_mac_array.sv": "test_bfw_random"}

HEADER = """\
# Deliberate test bugs. Every row is a one-line fault that is applied to a
# scratch copy of the RTL by run_mutants.py and never to the product. A row
# is killed when its test fails, an assertion fires or the cycle watchdog
# fires. Rows are drawn by draw.sh, later draws only add rows, and a row is
# removed only when it does not build or its line is gone. A run updates the
# line number of a line that has moved.
"""
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new",
           "suite", "module", "result", "note"]


# Operator search
def mask(expr):
    # Blank out part-selects, casts' widths and literals so that no operator
    # inside them is taken.
    out = list(expr)
    depth = 0
    start = None
    for i, c in enumerate(expr):
        if c == "[":
            if depth == 0:
                start = i
            depth += 1
        elif c == "]" and depth:
            depth -= 1
            if depth == 0 and ":" in expr[start:i]:
                for k in range(start, i + 1):
                    out[k] = "#"
    for m in re.finditer(r"\d*'[sS]?[bBhHdDoO][0-9a-fA-FxXzZ_]+|\d+'|\([^()]*\)'|'\{", expr):
        for k in range(m.start(), m.end()):
            out[k] = "#"
    return "".join(out)


def find(pattern, masked):
    m = re.search(pattern, masked)
    return m.start() if m else None


def replace_at(expr, pos, old, new):
    return expr[:pos] + new + expr[pos + len(old):]


def swap_arms(expr, masked):
    q = masked.find("?")
    if q < 0:
        return None
    depth = nest = 0
    colon = None
    for i in range(q + 1, len(masked)):
        c = masked[i]
        if c in "([{":
            depth += 1
        elif c in ")]}":
            if depth == 0:
                if colon is None:
                    return None
                return rebuild(expr, q, colon, i)
            depth -= 1
        elif c == "?" and depth == 0:
            nest += 1
        elif c == ":" and depth == 0:
            if nest:
                nest -= 1
            elif colon is None:
                colon = i
        elif c in ";," and depth == 0:
            if colon is None:
                return None
            return rebuild(expr, q, colon, i)
    return None


def rebuild(expr, q, colon, end):
    then_arm = expr[q + 1:colon].strip()
    else_arm = expr[colon + 1:end].strip()
    if "?" in then_arm:
        return None
    return f"{expr[:q + 1]} {else_arm} : {then_arm}{expr[end:]}"


def constant(expr, masked):
    m = re.search(r"(?<![\w'#.$])(\d+)(?![\w'#])", masked)
    if not m:
        return None
    return expr[:m.start()] + str(int(m.group(1)) + 1) + expr[m.end():]


BINARY = r"(?<![<>=!&|^~+\-*/%])"

OPERATORS = [
    ("== to !=", r"(?<![=!<>])==(?!=)", "==", "!="),
    ("!= to ==", r"!=(?!=)", "!=", "=="),
    ("<= to <", r"(?<![<>=!])<=(?!=)", "<=", "<"),
    (">= to >", r"(?<![<>=!])>=(?!=)", ">=", ">"),
    ("< to <=", r"(?<![<>])<(?![<=])", "<", "<="),
    ("> to >=", r"(?<![<>\-])>(?![>=])", ">", ">="),
    ("&& to ||", r"&&", "&&", "||"),
    ("|| to &&", r"\|\|", "||", "&&"),
    ("& to |", r"(?<![&~])&(?!&)", "&", "|"),
    ("| to &", r"(?<![|~])\|(?!\|)", "|", "&"),
    ("+ to -", r"(?<![+])\+(?![+:])", "+", "-"),
    ("- to +", r"(?<![-])-(?![-:>])", "-", "+"),
    ("swap ?: arms", None, None, None),
    ("drop ~", r"~(?![&|^])", "~", ""),
    ("drop !", r"!(?!=)", "!", ""),
    ("1'b1 to 1'b0", None, "1'b1", "1'b0"),
    ("1'b0 to 1'b1", None, "1'b0", "1'b1"),
    ("'0 to '1", None, "'0", "'1"),
    ("N to N+1", None, None, None),
]

lvalue = r"[A-Za-z_][\w.]*(?:\[[^\]]*\])*"
target = re.compile(r"^((?:[\w', ]+:\s*)?(?:assign\s+)?" + lvalue + r"\s*(?:<=|=)(?!=)\s*)")
condition = re.compile(r"^((?:end\s+)?(?:else\s+)?if\s*)\(")


label = re.compile(r"^((?:[\w']+\s*,\s*)*[\w']+\s*:(?!:)\s*)")


def mutate(text):
    m = target.match(text)
    c = condition.match(text)
    if c:
        # Only the condition, never the statement that follows it
        depth = 0
        for i in range(c.end() - 1, len(text)):
            depth += {"(": 1, ")": -1}.get(text[i], 0)
            if depth == 0:
                break
        else:
            i = len(text)
        head, expr, tail = text[:c.end()], text[c.end():i], text[i:]
        fault = mutate_expr(expr)
        return fault and (fault[0], head + fault[1] + tail)
    if m:
        head, expr = text[:m.end()], text[m.end():]
    else:
        n = label.match(text)
        head = n.group(1) if n else ""
        expr = text[len(head):]
        if expr.startswith("return"):
            head, expr = head + "return", expr[len("return"):]
    fault = mutate_expr(expr)
    return fault and (fault[0], head + fault[1])


def mutate_expr(expr):
    masked = mask(expr)
    for name, pattern, old, new in OPERATORS:
        result = None
        if name == "swap ?: arms":
            result = swap_arms(expr, masked)
        elif name == "N to N+1":
            result = constant(expr, masked)
        elif pattern is None:
            pos = expr.find(old)
            if pos >= 0:
                result = replace_at(expr, pos, old, new)
        else:
            pos = find(pattern, masked)
            if pos is not None:
                result = replace_at(expr, pos, old, new)
        if result is not None and result != expr:
            return name, result
    return None


# Existing rows
rows = []
header = HEADER
if add and os.path.exists(table):
    header = ""
    for line in open(table):
        if line.startswith("#"):
            header += line
            continue
        if not line.strip():
            continue
        cells = line.rstrip("\n").split("\t")
        if cells[0] == "id":
            continue
        rows.append(dict(zip(COLUMNS, cells)))
taken = {(r["file"], r["old"]) for r in rows}
wanted = add if add else TOTAL

candidates = []
for line in open(shuffled):
    unit, path, number, kind, text = line.rstrip("\n").split("\t")
    fault = mutate(text)
    if listing:
        print(f"{path}:{number}\t{kind}\t{fault[0] if fault else '-'}\t{text}\t{fault[1] if fault else ''}")
    elif fault and (path, text) not in taken:
        candidates.append((unit, path, number, kind, text, fault))
if listing:
    sys.exit(0)

picked = []
per_unit = {}
per_class = {}
for r in rows:
    per_unit[r["unit"]] = per_unit.get(r["unit"], 0) + 1
    per_class[r["class"]] = per_class.get(r["class"], 0) + 1
class_limit = (len(rows) + wanted + 1) // 2


def take(entry):
    picked.append(entry)
    taken.add((entry[1], entry[4]))
    per_unit[entry[0]] = per_unit.get(entry[0], 0) + 1
    per_class[entry[3]] = per_class.get(entry[3], 0) + 1


# First pass gives every unit its share, second pass fills the classes
for entry in candidates:
    unit, path, _, kind, text, _ = entry
    if len(picked) < wanted and per_unit.get(unit, 0) < MIN_PER_UNIT \
            and per_class.get(kind, 0) < class_limit and (path, text) not in taken:
        take(entry)
for entry in candidates:
    unit, path, _, kind, text, _ = entry
    if len(picked) < wanted and per_unit.get(unit, 0) < MAX_PER_UNIT \
            and per_class.get(kind, 0) < class_limit and (path, text) not in taken:
        take(entry)

if len(picked) < wanted:
    sys.exit(f"draw.sh: only {len(picked)} of {wanted} lines could be drawn")

first = max([int(r["id"][1:]) for r in rows] or [0]) + 1
if commit:
    header += f"# Rows M{first:02d} to M{first + wanted - 1:02d} drawn over the RTL of commit {commit}.\n"
for offset, (unit, path, number, kind, text, (operator, new)) in enumerate(picked):
    name = os.path.basename(path)
    suite = suites.get(name, unit_suite.get(unit, f"unit/{unit}"))
    spec = json.load(open(f"{root}/dv/tests/{suite}/suite.json"))
    rows.append({
        "id": f"M{first + offset:02d}", "unit": unit, "file": path, "line": number,
        "class": kind, "operator": operator, "old": text, "new": new,
        "suite": suite,
        "module": file_module.get(name, unit_module.get(unit, spec["modules"][0])),
        "result": "-", "note": "-",
    })

with open(table, "w") as out:
    out.write(header)
    out.write("\t".join(COLUMNS) + "\n")
    for r in rows:
        out.write("\t".join(r[c] for c in COLUMNS) + "\n")
print(f"{len(picked)} rows drawn, {len(rows)} in {table}")
EOF
