#!/usr/bin/env python3
"""Mutant table: draw one-line RTL faults, and run them against their tests or proofs."""

import argparse
import difflib
import glob
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
MUTANT_DIR = os.path.join(ROOT, "dv", "mutants")
TABLE = os.path.join(MUTANT_DIR, "mutants.tsv")
RETIRED = os.path.join(MUTANT_DIR, "retired.tsv")
DRAWS = os.path.join(MUTANT_DIR, "draws.tsv")
PACKAGE = os.path.join(ROOT, "rtl", "blh_pkg.sv")

COLUMNS = ["id", "unit", "file", "line", "class", "operator", "fault", "old", "new", "test", "anchor"]

# Rows a fault kind may hold before a line that offers only that kind is
# passed over, so that the table spreads over every kind
KIND_SHARE = 12

# Fixed random source of every draw
SEED = "bloemhof"

# Files drawn last, because their lines are being rewritten
LATE_FILES = ["rtl/sched/", "rtl/slice/blh_slice.sv", "rtl/top/", "rtl/fabric/"]

# Rows per file
ROWS_DEFAULT = 2
ROWS_PER_FILE = {
    "rtl/sched/blh_scheduler.sv": 5,
    "rtl/slice/blh_part_seq.sv": 5,
    "rtl/slice/blh_clk_ctrl.sv": 5,
    "rtl/slice/blh_pat_seq.sv": 5,
    "rtl/access/blh_snapshot.sv": 5,
    "rtl/access/blh_window_ram.sv": 4,
    "rtl/diag/blh_diag.sv": 5,
    "rtl/common/blh_ram_1p.sv": 1,
    "rtl/common/blh_sync.sv": 1,
    "rtl/common/blh_reset_sync.sv": 1,
}

# Fastest test that should catch a fault in each file, small build
TOP_TEST = "test-top TOP_BUILDS=small TOP_TEST=bist_e2e"
SLICE_TEST = "test-slice SLICE_BUILDS=small SLICE_TEST=bist_runs"
FILE_TESTS = {
    "rtl/access/": "test-access-small",
    "rtl/common/blh_fifo.sv": "test-common COMMON_TESTS=blh_fifo_tb",
    "rtl/common/blh_pipe.sv": "test-common COMMON_TESTS=blh_pipe_tb",
    "rtl/common/blh_ram_1p.sv": "test-common COMMON_TESTS=blh_ram_1p_tb",
    "rtl/common/blh_reset_ctrl.sv": "test-common COMMON_TESTS=blh_reset_ctrl_tb",
    "rtl/common/blh_rr_arb.sv": "test-common COMMON_TESTS=blh_rr_arb_tb",
    "rtl/common/blh_sync.sv": "test-part-seq-small",
    "rtl/common/blh_reset_sync.sv": "test-common COMMON_TESTS=blh_reset_sync_tb",
    "rtl/diag/": "test-diag-small",
    "rtl/fabric/blh_fabric_record.sv": "test-diag-record-small",
    "rtl/fabric/": "test-fabric-small",
    "rtl/sched/": "test-sched-small",
    "rtl/slice/blh_part_seq.sv": "test-part-seq-small",
    "rtl/slice/blh_part_guard.sv": "test-part-seq-small",
    "rtl/slice/blh_prpg.sv": "test-slice-units-small-blh_prpg_tb",
    "rtl/slice/blh_compactor.sv": "test-slice-units-small-blh_compactor_tb",
    "rtl/slice/blh_clk_ctrl.sv": "test-slice-units-small-blh_clk_ctrl_tb",
    "rtl/slice/blh_decomp.sv": "test-slice-units-small-blh_slice_ate_tb",
    "rtl/slice/blh_slice.sv": TOP_TEST,
    "rtl/slice/": SLICE_TEST,
    "rtl/top/": TOP_TEST,
    "rtl/blh_pkg.sv": "test-slice-units-small-blh_prpg_tb",
}

# Simulator each test target builds, to tell a build error from a kill
BINARIES = [
    ("test-access-", "build/access/obj_small/tb_access"),
    ("test-sched-", "build/sched/small/Vblh_sched_tb"),
    ("test-diag-record-", "build/sched/diag/record-small/Vblh_diag_record_tb"),
    ("test-diag-", "build/sched/diag/small/Vblh_diag_tb"),
    ("test-fabric-", "build/fabric/small/obj/sim"),
    ("test-part-seq-", "build/part_seq/small/obj/sim"),
    ("test-slice-units-", "build/slice_units/*/*/obj/sim"),
    ("test-slice ", "build/slice/small/obj/sim"),
    ("test-common", "build/tests/small/*/obj/sim"),
    ("test-top", "build/top/small/obj/sim"),
]

# Words that mark a term as one side of a handshake
HANDSHAKE = re.compile(r"valid|ready|ack|grant|credit|full|empty|pop|push|take|fire|done|req")
PRIORITY = re.compile(r"class|prio|key|rank|order|first|oldest|winner|above|masked|pick|grant")
RESET_IF = re.compile(r"if \(!\w*(rst|por)_n\w*\)")
TERM = r"!?~?[A-Za-z_][\w]*(?:\[[^\[\]]*\])*(?:\.[A-Za-z_]\w*(?:\[[^\[\]]*\])*)*"
SKIP = re.compile(r"^\s*(//|import|export|module|endmodule|input|output|parameter|localparam|typedef|"
                  r"logic|int |genvar|end\b(?! else)|`|\)|always|initial|assert|cover|assume|\$)")

# Lines passed over by an engineer after reading them, with the reason
PASSED_OVER = {
}


def struct_types(*paths):
    """Map each packed struct of the given files to its (type, field) list."""
    structs = {}
    for path in paths:
        with open(path) as handle:
            text = handle.read()
        for body, name in re.findall(r"typedef struct packed \{(.*?)\}\s*(\w+);", text, re.S):
            structs[name] = re.findall(r"^\s*(.+?)\s+(\w+);", body, re.M)
    return structs


STRUCTS = struct_types(PACKAGE, os.path.join(ROOT, "rtl", "access", "blh_access_pkg.sv"))


def variable_types(text):
    """Map each variable of a file declared with a struct type to that type."""
    types = {}
    for kind, name in re.findall(r"\b(blh_\w+_t)\s+(?:\[[^\]]*\]\s*)*(\w+)", text):
        types.setdefault(name, kind)
    return types


def expression_chain(text, position):
    """Names of the variable and fields that lead up to the dot at position."""
    chain, index = [], position
    while True:
        while index > 0 and text[index - 1] == "]":
            depth = 0
            for back in range(index - 1, -1, -1):
                depth += {"]": 1, "[": -1}.get(text[back], 0)
                if depth == 0:
                    index = back
                    break
            else:
                return None
        match = re.search(r"(\w+)$", text[:index])
        if not match:
            return None
        chain.insert(0, match.group(1))
        index = match.start()
        if index > 0 and text[index - 1] == ".":
            index -= 1
            continue
        return chain


def port_direction(module, port):
    for path in glob.glob(os.path.join(ROOT, "rtl", "**", f"{module}.sv"), recursive=True):
        with open(path) as handle:
            match = re.search(rf"^\s*(input|output|inout)\b[^;,]*?\b{port}\b\s*,?\s*$",
                              handle.read(), re.M)
        if match:
            return match.group(1)
    return None


def paren_depth(text, position):
    return text[:position].count("(") - text[:position].count(")")


def clean_end(text, position):
    """True where a removed term leaves a well-formed expression behind it."""
    rest = text[position:].lstrip()
    return rest == "" or rest[0] in ");,?:" or rest.startswith(("&&", "||", "begin"))


def op_negate(text, ctx):
    match = re.search(r"\bif \((.*)\) begin", text)
    if not match or RESET_IF.search(text):
        return None
    new = text[:match.start()] + f"if (!({match.group(1)})) begin" + text[match.end():]
    return new, f"condition ({short(match.group(1))}) inverted"


def drop_term(operator, text):
    """Drop the last term joined by the operator, returning (new text, term)."""
    found = None
    for match in re.finditer(rf"\s*{re.escape(operator)}\s*({TERM})", text):
        before = text[:match.start()].rstrip()
        if clean_end(text, match.end()) and before and (before[-1].isalnum() or before[-1] in "_])"):
            found = match
    if not found:
        return None
    return text[:found.start()] + text[found.end():], found.group(1)


def op_drop_and(text, ctx):
    dropped = drop_term("&&", text)
    if not dropped:
        return None
    return dropped[0], f"term {dropped[1]} dropped from a condition"


def op_drop_or(text, ctx):
    dropped = drop_term("||", text)
    if not dropped:
        return None
    return dropped[0], f"alternative {dropped[1]} dropped from a condition"


def op_drop_handshake(text, ctx):
    for operator in ("&&", "&"):
        dropped = drop_term(operator, text)
        if dropped and HANDSHAKE.search(dropped[1]) and not dropped[1].startswith("~"):
            return dropped[0], f"transfer no longer waits for {dropped[1]}"
        if dropped and HANDSHAKE.search(dropped[1]):
            return dropped[0], f"transfer no longer checks {dropped[1]}"
    return None


def replace_first(pattern, replacement, text, allow):
    for match in re.finditer(pattern, text):
        if allow(match):
            return text[:match.start()] + replacement + text[match.end():]
    return None


def op_compare(text, ctx, old, new, what):
    pattern = {"<": r"(?<![<=!])<(?![<=])", ">": r"(?<![>=\-])>(?![>=])",
               "<=": r"(?<![<=!])<=", ">=": r">="}[old]
    mutated = replace_first(pattern, new, text, lambda match: paren_depth(text, match.start()) > 0
                            or text.lstrip().startswith("assign"))
    if not mutated:
        return None
    return mutated, what


def op_bound(text, ctx):
    if not re.search(r"count|timeout|limit|cycle|len|depth|wait|timer|index|entry|pattern|shift|"
                     r"interval|credit|level|stall|settle|left", text):
        return None
    for old, new, what in ((">=", ">", "bound off by one (>= made >)"),
                           ("<", "<=", "bound off by one (< made <=)"),
                           (">", ">=", "bound off by one (> made >=)"),
                           ("<=", "<", "bound off by one (<= made <)")):
        result = op_compare(text, ctx, old, new, what)
        if result:
            return result
    for match in re.finditer(r"(==|!=)\s*(\d+)'d(\d+)", text):
        value = int(match.group(3))
        new = f"{match.group(1)} {match.group(2)}'d{value + 1}"
        return (text[:match.start()] + new + text[match.end():],
                f"count compared with {value + 1} instead of {value}")
    return None


def op_reset(text, ctx):
    match = re.search(r"return (\d+)'h([0-9A-Fa-f_]+);", text)
    if ctx["reset_function"] and match:
        value = int(match.group(2).replace("_", ""), 16)
        if value:
            new = value ^ (1 << (value.bit_length() - 1))
            return (text[:match.start()] + f"return {match.group(1)}'h{new:04X};" + text[match.end():],
                    f"reset value {value:X}h made {new:X}h")
    if not ctx["in_reset"]:
        return None
    for old, new in (("'0;", "'1;"), ("'1;", "'0;"), ("1'b0;", "1'b1;"), ("1'b1;", "1'b0;"),
                     ("'('0);", "'('1);")):
        if re.search(r"<=\s*(\w+)?" + re.escape(old), text):
            target = text.split("<=")[0].strip()
            return text.replace(old, new, 1), f"{target} resets to {new.rstrip(';')}"
    return None


def op_enable(text, ctx):
    if not ctx["in_ff"] or ctx["in_reset"]:
        return None
    match = re.search(r"\bif \((.*)\) begin", text)
    if not match or RESET_IF.search(text):
        return None
    return (text[:match.start()] + "if (1'b1) begin" + text[match.end():],
            f"flop loads without its enable ({short(match.group(1))})")


def op_priority(text, ctx):
    if not PRIORITY.search(text):
        return None
    for old, new in (("<", ">"), (">", "<")):
        result = op_compare(text, ctx, old, new, f"priority order reversed ({old} made {new})")
        if result:
            return result
    if "~{" in text:
        return text.replace("~{", "{", 1), "priority key no longer inverted"
    match = re.search(r"\{\s*([\w\[\]\.]+(?:\s*&\s*[\w\[\]\.]+)?)\s*,\s*"
                      r"([\w\[\]\.]+(?:\s*&\s*[\w\[\]\.]+)?)\s*([,}])", text)
    if match:
        return (text[:match.start()] + "{" + match.group(2) + ", " + match.group(1) + match.group(3)
                + text[match.end():], f"order of {match.group(1)} and {match.group(2)} swapped")
    match = re.search(r"\?\s*(\w+)\s*:\s*(\w+)\s*;", text)
    if match:
        return (text[:match.start()] + f"? {match.group(2)} : {match.group(1)};" + text[match.end():],
                f"{match.group(1)} and {match.group(2)} swapped in the choice")
    return None


def op_stage(text, ctx):
    if "<=" in text:
        split = text.index("<=") + 2
    elif re.search(r"(?<![=!<>])=(?!=)", text):
        split = re.search(r"(?<![=!<>])=(?!=)", text).end()
    else:
        return None
    right = text[split:]
    for match in re.finditer(r"\b(\w+?)_q(\d)\b", right):
        base, stage = match.group(1), int(match.group(2))
        for other in (stage - 1, stage + 1):
            name = f"{base}_q{other}"
            if other >= 0 and name in ctx["identifiers"]:
                kind = "early" if other < stage else "late"
                new = right[:match.start()] + name + right[match.end():]
                return text[:split] + new, f"{base} taken one stage {kind} (_q{stage} made _q{other})"
    return None


def op_stage_index(text, ctx):
    if not re.search(r"sync|stage|pipe|delay", text) or "<=" in text.split("=")[0]:
        return None
    match = re.search(r"\[(STAGES|DEPTH|DELAY)\s*-\s*(\d)\]|\[(\d)\];", text)
    if not match:
        return None
    if match.group(1):
        new = f"[{match.group(1)}-{int(match.group(2)) + 1}]"
    elif int(match.group(3)) > 0:
        new = f"[{int(match.group(3)) - 1}];"
    else:
        return None
    return text[:match.start()] + new + text[match.end():], "output taken one stage too early"


def op_xor(text, ctx):
    if "^" not in text:
        return None
    dropped = drop_term("^", text)
    if dropped:
        return dropped[0], f"term {dropped[1]} dropped from an XOR"
    return None


def op_poly(text, ctx):
    match = re.search(r"(\d+)'h([0-9A-Fa-f_]+)", text)
    if not match or "POLY" not in text:
        return None
    value = int(match.group(2).replace("_", ""), 16)
    bit = (value & -value) if value & 1 == 0 else ((value & ~1) & -(value & ~1))
    if not bit:
        return None
    new = f"{match.group(1)}'h{value & ~bit:X}"
    return text[:match.start()] + new + text[match.end():], f"term x^{bit.bit_length() - 1} dropped from the polynomial"


def op_taps(text, ctx):
    match = re.search(r"'\{([\d,\s]+)\}", text)
    if not match or "RING_TAP" not in text:
        return None
    values = [value.strip() for value in match.group(1).split(",")]
    values[-1] = str(int(values[-1]) + 1)
    return (text[:match.start()] + "'{" + ", ".join(values) + "}" + text[match.end():],
            "last feedback tap moved by one bit")


def op_field(text, ctx):
    assignment = re.search(r"(?<![=!<>])(<=|=)(?!=)", text)
    for match in re.finditer(r"(?<=[\w\]\)])\.([A-Za-z_]\w*)\b(?!\s*\()", text):
        if assignment and match.start() < assignment.start():
            continue
        chain = expression_chain(text, match.start())
        kind = ctx["types"].get(chain[0]) if chain else None
        for field in (chain or [])[1:]:
            kind = next((member_type for member_type, name in STRUCTS.get(kind, []) if name == field),
                        None)
        members = STRUCTS.get(kind, [])
        field = match.group(1)
        field_type = next((member_type for member_type, name in members if name == field), None)
        if field_type is None:
            continue
        position = [name for _, name in members].index(field)
        others = [name for member_type, name in members[position + 1:] + members[:position]
                  if member_type == field_type and name != field]
        if others:
            return (text[:match.start()] + "." + others[0] + text[match.end():],
                    f"field {field} of {kind} read as {others[0]}")
    return None


def op_raw_reset(text, ctx):
    match = re.search(r"\.(\w*rst_n\w*)\s*\((\s*)(\w+)(\s*)\)", text)
    if not match or match.group(3) in ("rst_n", "por_n") or not ctx["instance"]:
        return None
    if port_direction(ctx["instance"], match.group(1)) != "input":
        return None
    return text.replace(f"({match.group(2)}{match.group(3)}", f"({match.group(2)}rst_n", 1), \
        f"{ctx['instance']} {match.group(1)} taken from the raw warm reset"


def simple(name, kind, pattern, replacement, fault):
    def apply(text, ctx):
        match = re.search(pattern, text)
        if not match:
            return None
        left = re.findall(r"[\w\.\[\]]+", text[:match.start()])
        right = re.findall(r"[\w\.\[\]']+", text[match.end():])
        where = " ".join(left[-1:] + [replacement] + right[:1])
        return text[:match.start()] + replacement + text[match.end():], f"{fault} ({where})"
    return (name, kind, apply)


# Fault operators in a fixed order. Each has a kind, and a drawn line takes the
# applicable operator whose kind has the fewest rows so far.
OPERATORS = [
    ("negate-condition", "condition", op_negate),
    ("drop-and-term", "condition", op_drop_and),
    ("drop-or-term", "condition", op_drop_or),
    ("bound-off-by-one", "bound", op_bound),
    ("reset-value", "reset", op_reset),
    ("drop-enable", "enable", op_enable),
    ("swap-priority", "priority", op_priority),
    ("stage-shift", "stage", op_stage),
    ("stage-index", "stage", op_stage_index),
    ("drop-xor-term", "xor", op_xor),
    ("poly-drop-term", "xor", op_poly),
    ("tap-move", "xor", op_taps),
    ("drop-handshake", "handshake", op_drop_handshake),
    ("wrong-field", "field", op_field),
    ("raw-reset", "reset", op_raw_reset),
    simple("eq-to-ne", "condition", r"==", "!=", "equality test inverted"),
    simple("ne-to-eq", "condition", r"!=", "==", "inequality test inverted"),
    simple("and-to-or", "condition", r"&&", "||", "both conditions made either"),
    simple("or-to-and", "condition", r"\|\|", "&&", "either condition made both"),
]

# Operators of rows drawn before the kinds above, kept so that those rows still read
LEGACY_KINDS = {
    "lt-to-le": "bound", "ge-to-gt": "bound", "bitand-to-bitor": "condition",
    "xor-to-xnor": "xor", "plus-to-minus": "bound", "one-to-zero": "reset", "zero-to-one": "reset",
}


def short(text, limit=48):
    text = " ".join(text.split())
    return text if len(text) <= limit else text[:limit - 3] + "..."


def rtl_files():
    files = []
    for path in sorted(glob.glob(os.path.join(ROOT, "rtl", "**", "*.sv"), recursive=True)):
        relative = os.path.relpath(path, ROOT)
        if relative.startswith(("rtl/chk/", "rtl/build/")):
            continue
        files.append(relative)
    late = lambda path: next((rank + 1 for rank, prefix in enumerate(LATE_FILES)
                              if path.startswith(prefix)), 0)
    return sorted(files, key=lambda path: (late(path), path))


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "pkg"


def file_test(path):
    for prefix, test in FILE_TESTS.items():
        if path.startswith(prefix):
            return test
    return TOP_TEST


def line_contexts(lines):
    """Give each line its context: inside a reset branch, inside a flop block."""
    contexts = []
    in_reset = in_ff = in_check = False
    ff_indent = reset_indent = ""
    identifiers = set(re.findall(r"\b\w+\b", "".join(lines)))
    types = variable_types("".join(lines))
    instance = None
    reset_function = False
    for text in lines:
        indent = re.match(r"\s*", text).group(0)
        match = re.match(r"\s*(blh_\w+)\b(?!_t\b)(?!\s*::)", text)
        if match and not match.group(1).endswith(("_t", "_e")):
            instance = match.group(1)
        if re.search(r"function .*_reset\(", text):
            reset_function = True
        elif "endfunction" in text:
            reset_function = False
        if re.search(r"always_ff", text):
            in_ff, ff_indent = True, indent
        elif in_ff and re.match(rf"{ff_indent}end\b", text):
            in_ff = False
        if RESET_IF.search(text):
            in_reset, reset_indent = True, indent
            contexts.append({"in_reset": False, "in_ff": in_ff, "identifiers": identifiers,
                             "check": in_check, "types": types, "instance": instance,
                             "reset_function": reset_function})
            continue
        if in_reset and re.match(rf"{reset_indent}end\b", text):
            in_reset = False
        if re.search(r"`ifndef SYNTHESIS|`ifdef FORMAL", text):
            in_check = True
        elif in_check and "`endif" in text:
            in_check = False
        contexts.append({"in_reset": in_reset, "in_ff": in_ff, "identifiers": identifiers,
                         "check": in_check, "types": types, "instance": instance,
                         "reset_function": reset_function})
    return contexts


def judge(path, text, ctx, kind_counts, capped=True):
    """Return (operator, kind, new, fault) for a drawn line, or (None, reason)."""
    stripped = text.strip()
    constant = re.search(r"localparam .*(POLY|RING_TAP)", text)
    if not stripped or (SKIP.match(text) and not constant):
        return None, "declaration, header or block end"
    condition = re.search(r"\bif \((.*)\) begin", text)
    if condition and not re.search(r"[a-z]", re.sub(r"\d+'[bdh]", "", condition.group(1))):
        return None, "elaboration-time parameter check"
    if ctx["check"] or re.search(r"\$(display|error|fatal|info|warning)|assert", text):
        return None, "simulation-only check"
    if re.search(r"\bfor \(", text):
        return None, "loop bound, which synthesizes to the same logic"
    if re.search(r"\bunused\w*\s*=", text):
        return None, "lint sink for unused inputs, which drives no logic"
    if (path, stripped) in PASSED_OVER:
        return None, PASSED_OVER[(path, stripped)]
    found = []
    for order, (name, kind, apply) in enumerate(OPERATORS):
        result = apply(text, ctx)
        if result and result[0].strip() != stripped:
            found.append((kind_counts.get(kind, 0), order, name, kind, result[0], result[1]))
    if found and capped:
        shared = [item for item in found if item[0] < KIND_SHARE]
        if not shared:
            return None, f"its only fault kinds ({', '.join(sorted(set(item[3] for item in found)))}) have their share of rows"
        found = shared
    if not found:
        if RESET_IF.search(text):
            return None, "reset branch condition, whose inversion no engineer would miss"
        return None, "no operator gives a plausible fault"
    _, _, name, kind, new, fault = min(found)
    return (name, kind, new, fault), None


def draw(limit_files, replace=None):
    """Draw lines per file with shuf until every file has its rows."""
    table = read_table() if os.path.exists(TABLE) else []
    retired = read_rows(RETIRED) if os.path.exists(RETIRED) else []
    taken = {(row["file"], row["old"]) for row in table + retired}
    kind_counts = {}
    for row in table:
        kind = operator_kind(row["operator"])
        kind_counts[kind] = kind_counts.get(kind, 0) + 1
    number = max((int(row["id"][1:]) for row in table + retired), default=0)
    new_rows, log = [], []
    draw_id = time.strftime("%Y-%m-%d")
    for path in rtl_files():
        if limit_files and not any(path.startswith(prefix) for prefix in limit_files):
            continue
        have = sum(1 for row in table if row["file"] == path)
        want = have + replace.get(path, 0) if replace else ROWS_PER_FILE.get(path, ROWS_DEFAULT)
        if have >= want:
            continue
        with open(os.path.join(ROOT, path)) as handle:
            lines = handle.read().splitlines()
        contexts = line_contexts([line + "\n" for line in lines])
        listing = "".join(f"{number_}\n" for number_ in range(1, len(lines) + 1))
        order = subprocess.run(["bash", "-c", f"shuf --random-source=<(yes {SEED})"],
                               input=listing, capture_output=True, text=True,
                               check=True).stdout.split()
        passed = 0
        for capped, line_number in [(True, int(n)) for n in order] + [(False, int(n)) for n in order]:
            if have >= want:
                break
            text = lines[line_number - 1]
            if not text.strip() or (SKIP.match(text) and not re.search(r"localparam .*(POLY|RING_TAP)", text)):
                continue
            if (path, text.strip()) in taken:
                if capped:
                    log.append((path, line_number, "passed over", "line already in the table",
                                text.strip()))
                continue
            picked, reason = judge(path, text, contexts[line_number - 1], kind_counts, capped)
            if not picked:
                passed += 1
                if not capped:
                    reason = "second pass, every kind allowed: " + reason
                log.append((path, line_number, "passed over", reason, text.strip()))
                continue
            operator, kind, new, fault = picked
            number += 1
            ident = f"M{number:02d}"
            kind_counts[kind] = kind_counts.get(kind, 0) + 1
            control = bool(re.search(r"state|valid|ready|req|ack|start|done|abort|hold|grant|"
                                     r"credit|busy|if \(|case|stall|pending", text))
            row = {"id": ident, "unit": unit_of(path), "file": path, "line": str(line_number),
                   "class": "control" if control else "data", "operator": operator,
                   "fault": fault, "old": text.strip(), "new": new.strip(),
                   "test": file_test(path)}
            new_rows.append(row)
            taken.add((path, text.strip()))
            table.append(row)
            have += 1
            log.append((path, line_number, ident, f"{operator}: {fault}", text.strip()))
        print(f"{path}: {have} of {want} rows, {passed} draws passed over", flush=True)

    write_table(table)
    new_log = not os.path.exists(DRAWS)
    with open(DRAWS, "a") as handle:
        if new_log:
            handle.write("# Every drawn line and what became of it, appended by scripts/mutants.py draw\n")
            handle.write("# draw\tfile\tline\toutcome\treason\ttext\n")
        for path, line, outcome, reason, text in log:
            handle.write("\t".join([f"{draw_id} shuf --random-source=<(yes {SEED})", path,
                                    str(line), outcome, reason, text]) + "\n")
    for path, line, outcome, reason, text in log:
        print(f"  {path}:{line} {outcome}: {reason}")
    print(f"drew {len(new_rows)} rows into {os.path.relpath(TABLE, ROOT)}")


def operator_kind(name):
    for operator, kind, _ in OPERATORS:
        if operator == name:
            return kind
    return LEGACY_KINDS.get(name, "condition")


def read_rows(path):
    with open(path) as handle:
        lines = [line.rstrip("\n") for line in handle if line.strip()]
    header = next(line[2:].split("\t") for line in lines if line.startswith("# id"))
    return [dict(zip(header, line.split("\t"))) for line in lines if not line.startswith("#")]


def read_table():
    return read_rows(TABLE)


def write_table(rows):
    with open(TABLE, "w") as handle:
        handle.write("# Deliberate test bugs. Each row is applied to a copy of the repository, never to the product.\n")
        handle.write("# " + "\t".join(COLUMNS) + "\n")
        for row in sorted(rows, key=lambda row: int(row["id"][1:])):
            handle.write("\t".join(row.get(column, "") for column in COLUMNS) + "\n")


def retire(ident, reason):
    """Move a row out of the table into the retired list, so its id is never reused."""
    table = read_table()
    row = next((row for row in table if row["id"] == ident), None)
    if row is None:
        print(f"retire: no row {ident}")
        return 1
    new_file = not os.path.exists(RETIRED)
    header = COLUMNS + ["reason"]
    if not new_file:
        with open(RETIRED) as handle:
            header = next(line[2:].rstrip("\n").split("\t") for line in handle if line.startswith("# id"))
    row = dict(row, reason=reason)
    with open(RETIRED, "a") as handle:
        if new_file:
            handle.write("# Rows taken out of the mutant table, whose ids are not reused\n")
            handle.write("# " + "\t".join(header) + "\n")
        handle.write("\t".join(row.get(column, "") for column in header) + "\n")
    write_table([other for other in table if other["id"] != ident])
    print(f"retired {ident}: {reason}")
    return 0


def drawn_line(ident, path, line, lines):
    """Follow the recorded line through the file's edits since its row was committed."""
    git = ["git", "-C", ROOT]
    commit = subprocess.run(git + ["log", "--reverse", "--format=%H", "-S", ident + "\t", "--",
                                   os.path.relpath(TABLE, ROOT)],
                            capture_output=True, text=True).stdout.split()
    if not commit:
        return None
    drawn = subprocess.run(git + ["show", f"{commit[0]}:{path}"], capture_output=True,
                           text=True).stdout.splitlines(True)
    for tag, old_start, old_end, new_start, _ in difflib.SequenceMatcher(
            None, drawn, lines, autojunk=False).get_opcodes():
        if tag == "equal" and old_start <= int(line) - 1 < old_end:
            return new_start + int(line) - 1 - old_start
    return None


def matching_lines(lines, old):
    exact = [index for index, text in enumerate(lines) if text.strip() == old]
    return exact or [index for index, text in enumerate(lines) if old in text]


def read_lines(root, path):
    full = os.path.join(root, path)
    if not os.path.exists(full):
        return None
    with open(full) as handle:
        return handle.readlines()


def anchor_for(lines, index):
    """Nearest line above index that is unique in the file, with no copy of the old text
    between it and index, so that the pair names exactly one line."""
    old = lines[index].strip()
    for above in range(index - 1, -1, -1):
        text = lines[above].strip()
        if text == old:
            return None
        if text and not text.startswith("//") and sum(
                1 for other in lines if other.strip() == text) == 1:
            return text
    return None


def place_row(row, root=ROOT):
    """Find a row's line in the tree at root.

    Returns (status, path, index, detail), status being found, moved, ambiguous or gone.
    Text on several lines is taken only below the row's anchor, the nearest unique line
    above it, because a pick by line number or by nearness would be left to chance."""
    path, old, recorded = row["file"], row["old"], int(row["line"]) - 1
    lines = read_lines(root, path)
    matches = matching_lines(lines, old) if lines is not None else []
    if len(matches) > 1:
        anchor = row.get("anchor", "")
        heads = [index for index, text in enumerate(lines) if anchor and text.strip() == anchor]
        if len(heads) != 1:
            return "ambiguous", path, None, f"{len(matches)} lines hold the old text and no anchor names one"
        below = [index for index in matches if index > heads[0]]
        if not below:
            return "ambiguous", path, None, "no line with the old text below its anchor"
        matches = below[:1]
    if len(matches) == 1:
        index = matches[0]
        return ("found" if index == recorded else "moved"), path, index, f"{path}:{index + 1}"

    # Look for a line that left its file, for example in a split, in the same folder
    elsewhere = []
    for other in sorted(glob.glob(os.path.join(root, os.path.dirname(path), "*.sv"))):
        other_path = os.path.relpath(other, root)
        for index in matching_lines(read_lines(root, other_path), old):
            elsewhere.append((other_path, index))
    if len(elsewhere) == 1:
        other_path, index = elsewhere[0]
        return "moved", other_path, index, f"{other_path}:{index + 1}"
    if elsewhere:
        return "ambiguous", path, None, "in " + ", ".join(f"{p}:{i + 1}" for p, i in elsewhere)
    return "gone", path, None, "the old text is nowhere in its folder"


def check(update):
    """Place every row on the current tree, without running a test."""
    table = read_table()
    counts, gone, changed = {}, [], False
    for row in table:
        status, path, index, detail = place_row(row)
        lines = read_lines(ROOT, path)

        # Pin text found on several lines by its anchor, picking the line the file's
        # edits carried the recorded line to, else the recorded line itself
        if status == "ambiguous" and lines is not None and len(matching_lines(lines, row["old"])) > 1:
            followed = drawn_line(row["id"], path, row["line"], lines)
            recorded = int(row["line"]) - 1
            pick = next((index for index in (followed, recorded) if index is not None
                         and index < len(lines) and lines[index].strip() == row["old"]), None)
            anchor = anchor_for(lines, pick) if pick is not None else None
            detail += f", pinned at {path}:{pick + 1} below '{short(anchor)}'" if anchor else \
                ", cannot be pinned"
            if update and anchor:
                row["anchor"], row["line"], changed = anchor, str(pick + 1), True
        counts[status] = counts.get(status, 0) + 1
        print(f"{row['id']}: {status} {detail if status != 'found' else ''}".rstrip(), flush=True)
        if status == "moved" and update:
            row["file"], row["line"], changed = path, str(index + 1), True
        if status == "gone":
            gone.append(row)
    print("check: " + ", ".join(f"{counts.get(s, 0)} {s}" for s in ("found", "moved", "gone", "ambiguous")))
    if not update:
        return 1 if gone or counts.get("ambiguous") else 0
    if changed:
        write_table(table)
    for row in gone:
        retire(row["id"], "line gone")
    replace = {}
    for row in gone:
        replace[row["file"]] = replace.get(row["file"], 0) + 1
    if replace:
        draw(list(replace), replace)
    unresolved = [row["id"] for row in read_table() if place_row(row)[0] in ("ambiguous", "gone")]
    if unresolved:
        print("still unplaced: " + ", ".join(unresolved))
    return 1 if unresolved else 0


def binary_for(test):
    for prefix, pattern in BINARIES:
        if test.startswith(prefix):
            return pattern
    return None


def kill_session(session):
    """Stop every process of a session. eqy runs make and each sby in a process
    group of its own, so stopping the run's first group would leave them running."""
    for _ in range(3):
        found = False
        for entry in os.listdir("/proc"):
            if not entry.isdigit():
                continue
            try:
                with open(f"/proc/{entry}/stat") as handle:
                    stat = handle.read()
            except OSError:
                continue
            fields = stat[stat.rfind(")") + 2:].split()
            if fields[0] == "Z" or int(fields[3]) != session:
                continue
            found = True
            try:
                os.kill(int(entry), signal.SIGKILL)
            except ProcessLookupError:
                pass
        if not found:
            return
        time.sleep(0.2)


def run_one(row, work, timeout):
    """Apply one row to a copy and run its test; a failing test kills it."""
    ident, path, old, new, test = row["id"], row["file"], row["old"], row["new"], row["test"]
    copy = os.path.join(work, ident)
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT, copy, ignore=lambda folder, names: [
        name for name in names if folder == ROOT and name in ("build", ".git")])
    proof = test.startswith(("eqy ", "sby "))
    moved = ""
    if path:
        status, path, index, where = place_row(row, copy)
        if status in ("gone", "ambiguous"):
            return ident, status.upper(), where, 0.0
        lines = read_lines(copy, path)
        moved = f", moved to {where}" if status == "moved" else ""
        lines[index] = lines[index].replace(old, new, 1)

        # Write the mutated file over the copy, or beside it for an eqy proof
        target = os.path.join(copy, "mutant" if test.startswith("eqy ") else "", path)
        os.makedirs(os.path.dirname(target), exist_ok=True)
        with open(target, "w") as handle:
            handle.writelines(lines)
    if test.startswith("eqy "):
        command = ["eqy", "-j", "2", "-f", test.split()[1], "-d", "build/eqy"]
    elif proof:
        # An sby row proves on the mutated copy that the changed term never
        # decides anything, so the mutant behaves as the original
        command = ["sby", "-f", "-d", "build/sby"] + test.split()[1:]
    else:
        # The make targets' own wall-clock limits sit above the script's, so
        # that a hang is reported as a time-out and never counted as a kill.
        limit = str(timeout + 120)
        # Keep the simulator that a pattern rule builds, which make would
        # otherwise delete as an intermediate file, so that its presence
        # tells a build error from a kill.
        # Empty the known-failing lists, because a run that fails must fail
        # here whatever the regression forgives.
        command = ["make", "-C", copy, "--eval=.SECONDARY:", "COVERAGE=0", "TOP_PARALLEL=1", "TOP_OPT_FAST=-O0",
                   f"SLICE_TIMEOUT={limit}", f"TOP_TIMEOUT={limit}", f"TEST_TIMEOUT={limit}",
                   "TOP_KNOWN_FAILING=", "SLICE_KNOWN_FAILING=", "SLICE_UNITS_KNOWN_FAILING="] + \
            re.findall(r"\w+=(?:[\w-]+(?: (?![\w-]+=)[\w-]+)*)|\S+", test)
    print(f"{ident}: running {' '.join(command if proof else command[4:])}{moved}", flush=True)
    start = time.time()
    log = os.path.join(work, f"{ident}.log")
    process = subprocess.Popen(command, cwd=copy, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True, env=dict(os.environ, TMPDIR="/tmp"),
                               start_new_session=True)
    try:
        output, _ = process.communicate(timeout=timeout * 2 if proof else timeout)
        status = process.returncode
    except subprocess.TimeoutExpired:
        # Stop the whole run, simulator included, not only make
        kill_session(process.pid)
        output, _ = process.communicate()
        status = None
    seconds = time.time() - start
    with open(log, "w") as handle:
        handle.write(output)
    detail = os.path.relpath(log, ROOT) + moved
    if status is None:
        return ident, "TIMED OUT", detail, seconds
    if proof:
        # Only a PASS status counts. FAIL, UNKNOWN, ERROR or no status at all fails.
        if test.startswith("sby ") and status == 0:
            status_file = os.path.join(copy, "build", "sby", "status")
            words = []
            if os.path.exists(status_file):
                with open(status_file) as handle:
                    words = handle.read().split()
            status = 0 if words[:1] == ["PASS"] else 1
        return ident, "proved equivalent" if status == 0 else "PROOF FAILED", detail, seconds
    binary = binary_for(test)
    if binary is None or not glob.glob(os.path.join(copy, binary)):
        return ident, "BUILD ERROR", detail, seconds
    if not path:
        return ident, "passes" if status == 0 else "FAILS UNMUTATED", detail, seconds
    shutil.rmtree(copy, ignore_errors=True)
    return ident, "killed" if status != 0 else "SURVIVED", detail, seconds


def run(jobs, known, only, work, timeout):
    """Run every row and print one verdict a row."""
    rows = [row for row in read_table() if not only or row["id"] in only]
    if not rows:
        print("no mutant rows selected")
        print("0 passed, 1 failed")
        return 1
    os.makedirs(work, exist_ok=True)

    # Run each test once unmutated, because a kill means nothing if the test
    # fails anyway. Tests of one testbench share a build and run together.
    groups = {}
    for test in sorted({row["test"] for row in rows if not row["test"].startswith(("eqy ", "sby "))}):
        # One base run per test, so that a failing test blocks only its own rows
        key, name = test, ""
        groups.setdefault(key, []).append((test, name))
    bases, base_of = [], {}
    for key, members in groups.items():
        names = " ".join(name for _, name in members if name)
        test = f"{key}={names}" if names else key
        ident = "base-" + re.sub(r"\W+", "-", key).strip("-")
        bases.append({"id": ident, "file": "", "old": "", "new": "", "line": "0", "test": test})
        for member, _ in members:
            base_of[member] = ident

    # Start the longest tests first
    weight = lambda row: (0 if row["test"].startswith(("eqy ", "sby ")) else
                          1 if row["test"].startswith("test-top") else
                          2 if row["test"].startswith("test-slice ") else 3)
    queue = sorted(bases + rows, key=weight)
    print(f"running {len(rows)} mutants and {len(bases)} unmutated tests, {jobs} at a time",
          flush=True)
    start = time.time()
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        results = list(pool.map(lambda row: run_one(row, work, timeout), queue))
    verdicts = {ident: verdict for ident, verdict, _, _ in results}
    passed = failed = 0
    for ident, verdict, detail, seconds in (item for item in results if item[0].startswith("base-")):
        covered = {row["id"] for row in rows if base_of.get(row["test"]) == ident}
        if verdict != "passes" and covered and covered <= known:
            verdict += ", its rows are listed known issues"
        print(f"{ident}: {verdict} in {seconds:.0f} s ({detail})")
        if verdict != "passes" and not (covered and covered <= known):
            failed += 1
    counts = {}
    for ident, verdict, detail, seconds in sorted(
            (item for item in results if not item[0].startswith("base-")),
            key=lambda item: int(item[0][1:])):
        row = next(row for row in rows if row["id"] == ident)
        if verdict == "killed" and verdicts.get(base_of.get(row["test"])) != "passes":
            verdict = "NOT JUDGED (test fails unmutated)"
        if verdict == "SURVIVED" and ident in known:
            verdict = "survived (known issue)"
        if verdict.startswith("NOT JUDGED") and ident in known:
            verdict = "not judged (known issue)"
        counts[verdict] = counts.get(verdict, 0) + 1
        print(f"{ident}: {verdict} in {seconds:.0f} s, {row['fault']} ({detail})", flush=True)
        if verdict in ("killed", "proved equivalent", "survived (known issue)",
                       "not judged (known issue)"):
            passed += 1
        else:
            failed += 1
    print("verdicts: " + ", ".join(f"{count} {verdict}" for verdict, count in sorted(counts.items())))
    print(f"wall time {time.time() - start:.0f} s")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    draw_cmd = sub.add_parser("draw")
    draw_cmd.add_argument("files", nargs="*", help="file or folder prefixes to draw for, all if none")
    retire_cmd = sub.add_parser("retire")
    retire_cmd.add_argument("id")
    retire_cmd.add_argument("reason")
    check_cmd = sub.add_parser("check")
    check_cmd.add_argument("--update", action="store_true",
                           help="write moved lines and anchors, retire gone rows and draw their replacements")
    run_cmd = sub.add_parser("run")
    run_cmd.add_argument("--jobs", type=int, default=4)
    run_cmd.add_argument("--known", default="",
                         help="comma-separated rows that survive today, each a listed known issue")
    run_cmd.add_argument("--only", default="", help="comma-separated rows to run, all if empty")
    run_cmd.add_argument("--proofs", action="store_true", help="run only the eqy and sby rows")
    run_cmd.add_argument("--timeout", type=int, default=420,
                         help="wall-clock limit per test row in seconds, twice that per proof")
    run_cmd.add_argument("--work", default=os.path.join(ROOT, "build", "mutants"),
                         help="folder for the mutated copies and logs")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args.files)
        return 0
    if args.command == "retire":
        return retire(args.id, args.reason)
    if args.command == "check":
        return check(args.update)
    split = lambda text: set(item.strip() for item in text.split(",") if item.strip())
    only = split(args.only)
    if args.proofs:
        only = {row["id"] for row in read_table() if row["test"].startswith(("eqy ", "sby "))} & (only or {
            row["id"] for row in read_table()})
    return run(args.jobs, split(args.known), only, os.path.abspath(args.work), args.timeout)


if __name__ == "__main__":
    sys.exit(main())
