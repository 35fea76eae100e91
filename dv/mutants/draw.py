#!/usr/bin/env python3
"""Draw mutant lines from the units' RTL and append them to mutants.tsv."""
import argparse
import hashlib
import re
import subprocess
import sys
import tempfile
import zlib
from pathlib import Path

UNITS = "rx tcorr weight acc jetfind sort_out jettime classify monitor ctrl xchg servo".split()
# Units that came after the first draw get rows of their own with --unit, outside PER_KIND, or
# belong to the feature that brought them
OWN_DRAW = {"xchg", "servo"}
# Features and repairs that came after a release get rows of their own with --feature, on the
# code lines their paths gained since that release. Lines added by the commits of other changes
# to the same files are left out.
FEATURES = {
    "vtxtime": {
        "since": "dd65f50",
        "paths": """rtl/xchg rtl/rx rtl/tcorr rtl/sort_out/tsk_out.sv rtl/monitor
            rtl/ctrl/tsk_ctrl_cfg.sv rtl/ctrl/tsk_ctrl_pkg.sv rtl/top""".split(),
        "leave_out": ["1c5d8aa", "38cbdec"],
    },
    "oot": {
        "since": "27216a3",
        "paths": """rtl/jetfind rtl/sort_out rtl/jettime/tsk_jettime_lane.sv
            rtl/jettime/tsk_jettime_pkg.sv rtl/classify rtl/monitor/tsk_monitor.sv
            rtl/ctrl/tsk_ctrl_cfg.sv rtl/ctrl/tsk_ctrl_pkg.sv rtl/rx/tsk_rx.sv""".split(),
        "leave_out": [],
    },
    "servo": {
        "since": "0163d77",
        "paths": """rtl/servo rtl/monitor rtl/tcorr rtl/ctrl rtl/rx/tsk_rx.sv""".split(),
        "leave_out": [],
    },
    "tau": {
        "since": "6c85830",
        "paths": """rtl/jetfind rtl/sort_out rtl/jettime rtl/classify rtl/monitor/tsk_monitor.sv
            rtl/ctrl""".split(),
        "leave_out": ["2618568", "eec064b", "b0f2c5b"],
    },
    "upset": {
        "since": "588d4b9",
        "paths": """rtl/common/tsk_secded_enc.sv rtl/common/tsk_secded_dec.sv
            rtl/common/tsk_tmr_reg.sv rtl/common/tsk_scrub.sv rtl/common/tsk_scrub_copy.sv
            rtl/tcorr rtl/weight rtl/classify rtl/monitor rtl/servo rtl/ctrl
            rtl/sort_out/tsk_out.sv rtl/xchg""".split(),
        "leave_out": ["4aef62c"],
    },
    "spyrun": {
        "since": "9efc71b",
        "paths": """rtl/ctrl/tsk_ctrl_regs.sv rtl/monitor/tsk_mon_spy.sv
            rtl/xchg/tsk_xchg.sv""".split(),
        "leave_out": [],
    },
    "spygate": {
        "since": "e40d1cf",
        "paths": ["rtl/monitor/tsk_mon_spy.sv"],
        "leave_out": [],
    },
}

# Shared modules of rtl/common belong to no unit's file list, so each names the unit whose
# testbench runs its mutants
SHARED = {
    "rtl/common/tsk_secded_enc.sv": "upset",
    "rtl/common/tsk_secded_dec.sv": "upset",
    "rtl/common/tsk_tmr_reg.sv": "upset",
    "rtl/common/tsk_scrub.sv": "tcorr",
    "rtl/common/tsk_scrub_copy.sv": "tcorr",
}
PER_KIND = 15
SEED = b"torsk-l1t mutants"
TABLE = Path("dv/mutants/mutants.tsv")
COLUMNS = "id unit file line kind old new test".split()

SKIP_WORDS = set("""logic wire reg bit int integer genvar input output inout parameter localparam
    typedef import export module endmodule package endpackage function endfunction task endtask
    always always_ff always_comb always_latch initial for generate endgenerate begin end
    assert assume cover""".split())
CONTROL_PARTS = set("fsm en we re req ack cnt".split())
CONTROL_WORDS = "state valid start enable ready done busy count".split()
CLOCKING = r"\b(clk_i|rst_ni)\b|\$(error|fatal)"
CONSTANT = r"(\d+'[bdh][\w]+|'[01]|\d+|[A-Z]\w*|\w+'\(\w+\))"


def depth_at(code, pos):
    return sum(1 if c in "([{" else -1 if c in ")]}" else 0 for c in code[:pos])


def comparisons(code, op):
    """Positions of op used as a comparison, which for <= leaves out the assignment."""
    found = [m.start() for m in re.finditer(f" {re.escape(op)} ", code)]
    if op != "<=":
        return found
    blocking = [m.start() for m in re.finditer(r"(?<![<>=!])=(?!=)", code)
                if depth_at(code, m.start()) == 0]
    result, assigned = [], False
    for pos in found:
        if depth_at(code, pos) > 0 or assigned or any(b < pos for b in blocking):
            result.append(pos)
        else:
            assigned = True
    return result


def replace_at(code, pos, old, new):
    return code[:pos] + new + code[pos + len(old):]


def first(code, old, new):
    pos = code.find(old)
    return None if pos < 0 else replace_at(code, pos, old, new)


def compare(op, new):
    def apply(code):
        found = comparisons(code, op)
        return replace_at(code, found[0], f" {op} ", f" {new} ") if found else None
    return apply


def invert_condition(code):
    m = re.match(r"((?:end )?(?:else )?if \()", code)
    if not m:
        return None
    for end in range(m.end(), len(code)):
        if code[end] == ")" and depth_at(code, end + 1) == 0:
            return code[:m.end()] + "!(" + code[m.end():end] + ")" + code[end:]
    return None


def drop_not(code):
    m = re.search(r"!(?!=)", code)
    return None if not m else code[:m.start()] + code[m.end():]


def flip_bit(code):
    m = re.search(r"1'b[01]|(?<![\w'])'[01]", code)
    if not m:
        return None
    text = m.group()
    return code[:m.start()] + text[:-1] + ("1" if text[-1] == "0" else "0") + code[m.end():]


def swap_ternary(code):
    ask = code.find(" ? ")
    if ask < 0 or not code.endswith(";") or code.count("?") != 1:
        return None
    tail = code[ask + 3:-1]
    colons = [i for i, c in enumerate(tail) if c == ":" and depth_at(tail, i) == 0]
    if len(colons) != 1 or depth_at(tail, len(tail)) != 0:
        return None
    a, b = tail[:colons[0]].strip(), tail[colons[0] + 1:].strip()
    return code[:ask + 3] + f"{b} : {a};"


def drop_or_term(code):
    m = re.search(r" \|\| !?[\w.]+(\[[^\]]*\])*(?=\)|;| \|\||$)", code)
    return None if not m else code[:m.start()] + code[m.end():]


def off_by_one(code):
    for m in re.finditer(r"(?<![\w'\[:])(\d+'d)?(\d+)(?![\w'\]:]|\)')", code):
        if "[" not in code[:m.start()].rsplit("]", 1)[-1]:
            return code[:m.start(2)] + str(int(m.group(2)) + 1) + code[m.end(2):]
    return None


OPERATORS = {
    "== to !=": compare("==", "!="),
    "!= to ==": compare("!=", "=="),
    "< to <=": compare("<", "<="),
    "<= to <": compare("<=", "<"),
    "> to >=": compare(">", ">="),
    ">= to >": compare(">=", ">"),
    "+ to -": lambda c: first(c, " + ", " - "),
    "- to +": lambda c: first(c, " - ", " + "),
    "&& to ||": lambda c: first(c, " && ", " || "),
    "|| to &&": lambda c: first(c, " || ", " && "),
    "& to |": lambda c: first(c, " & ", " | "),
    "| to &": lambda c: first(c, " | ", " & "),
    "invert condition": invert_condition,
    "drop !": drop_not,
    "flip constant bit": flip_bit,
    "swap ternary arms": swap_ternary,
    "drop OR term": drop_or_term,
    "constant + 1": off_by_one,
}


def code_lines(name):
    """Code lines of one file, outside assertions and declarations."""
    skipping = False
    balance = None
    for number, text in enumerate(Path(name).read_text().splitlines(), 1):
        code = text.split("//")[0].strip()
        if code.startswith("`ifndef SYNTHESIS"):
            skipping = True
        elif skipping and code.startswith("`endif"):
            skipping = False
        if skipping or not code:
            continue

        # Declarations, headers and macro calls, up to the end of their statement
        head = re.match(r"[\w`$]+", re.sub(r"^end (?=else)", "", code))
        word = head.group() if head else ""
        declaration = re.match(r"\w+_[te](\s+\[.*\])?\s+\w", code)
        if balance is None and (word in SKIP_WORDS or declaration or word.startswith("`")):
            balance = 0
        if balance is not None:
            balance += depth_at(code, len(code))
            if balance <= 0 and code.endswith((";", "begin", "end", ")")):
                balance = None
            continue

        if code.startswith((".", "#")) or re.search(CLOCKING, code):
            continue
        yield number, code


def candidates(unit_dir):
    """Code lines of the unit's listed files."""
    for listing in sorted(unit_dir.glob("*.f")):
        for name in listing.read_text().split():
            for number, code in code_lines(name):
                yield listing.stem, name, number, code


def shared_candidates():
    """Code lines of the shared modules, each with the unit that tests it."""
    for name, unit in SHARED.items():
        for number, code in code_lines(name):
            yield unit, name, number, code


def kind_of(code):
    parts = {part for name in re.findall(r"[a-z]\w*", code) for part in name.split("_")}
    named = parts & CONTROL_PARTS or any(w in part for part in parts for w in CONTROL_WORDS)
    tests = re.match(r"(end )?(else )?(if|case|unique case|priority case|while)\b", code)
    compares = any(comparisons(code, op) for op in ("==", "!=", "<", "<=", ">", ">="))
    loads = re.search(rf"\w_[qd](\[.*\])? +<?= {CONSTANT};$", code)
    return "control" if named or tests or compares or loads else "datapath"


def mutate(file, code):
    """One fault from the operators that apply, picked by a checksum of the line."""
    casts = [m.span() for m in re.finditer(r"\([^()]*\)'", code)]
    faults = []
    for op, apply in OPERATORS.items():
        new = apply(code)
        if not new or new == code:
            continue
        at = next((i for i, (a, b) in enumerate(zip(code, new)) if a != b), len(code))
        if not any(start <= at < end for start, end in casts):
            faults.append((op, new))
    if not faults:
        return None
    return faults[zlib.crc32(f"{file}:{code}".encode()) % len(faults)]


def git_diff(*revisions, paths):
    """Added lines of a diff, as file name, line number and text."""
    out = subprocess.run(["git", "diff", "-U0", "--no-color", "--no-ext-diff", "--no-renames",
                          "--src-prefix=a/", "--dst-prefix=b/", *revisions, "--", *paths],
                         capture_output=True, text=True, check=True).stdout
    file = number = None
    for text in out.splitlines():
        if text.startswith("+++ "):
            file = text[6:] if text.startswith("+++ b/") else None
        elif text.startswith("@@ "):
            number = int(re.match(r"@@ -\S+ \+(\d+)", text).group(1))
        elif text.startswith("+") and file:
            yield file, number, text[1:]
            number += 1


def later(name):
    """Features that started from a release after this feature's own."""
    since = FEATURES[name]["since"]
    return [other for other, feature in FEATURES.items()
            if feature["since"] != since and subprocess.run(
                ["git", "merge-base", "--is-ancestor", since, feature["since"]]).returncode == 0]


def feature_lines(name):
    """Code lines of the feature's paths added since its release, as file, number and code."""
    feature = FEATURES[name]

    # A commit left out of a later feature came after this release too, and is no feature's
    left_out = feature["leave_out"] + [commit for newer in later(name)
                                       for commit in FEATURES[newer]["leave_out"]]
    other = {(file, text.split("//")[0].strip())
             for commit in left_out
             for file, _, text in git_diff(f"{commit}^", commit, paths=feature["paths"])}

    # A line that a later feature added belongs to that feature alone
    other |= {(file, code) for newer in later(name) for file, _, code in feature_lines(newer)}
    added = {}
    for file, number, _ in git_diff(feature["since"], paths=feature["paths"]):
        added.setdefault(file, set()).add(number)
    return {(file, number, code)
            for file, numbers in added.items() if file.endswith(".sv")
            for number, code in code_lines(file)
            if number in numbers and (file, code) not in other}


def shuffled(lines, source):
    # shuf turns an empty pool into one empty line
    if not lines:
        return []
    out = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(lines) + "\n",
                         capture_output=True, text=True, check=True).stdout
    return out.splitlines()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    group = parser.add_mutually_exclusive_group()
    group.add_argument("--unit", choices=sorted(OWN_DRAW),
                       help="draw for this unit alone, with a seed of its own")
    group.add_argument("--feature", choices=sorted(FEATURES),
                       help="draw on the lines this feature added, with a seed of its own")
    parser.add_argument("--count", type=int, default=0,
                        help="rows the unit or feature should have, half control and half datapath")
    args = parser.parse_args()
    if (args.unit or args.feature) and (args.count <= 0 or args.count % 2):
        parser.error("--unit and --feature need an even --count")

    rows = []
    if TABLE.exists():
        rows = [line.split("\t") for line in TABLE.read_text().splitlines()[1:] if line]
    taken = {(row[2], row[5]) for row in rows}

    # A feature's rows are those on its lines, and the other draws leave those lines alone
    lines = {name: feature_lines(name) for name in FEATURES}
    feature_codes = {name: {(file, code) for file, _, code in found}
                     for name, found in lines.items()}
    outside = set().union(*feature_codes.values())

    # A unit draw only sees its own lines and rows, the main draw leaves those units out, and a
    # feature draw sees the feature's lines in every unit
    if args.feature:
        dirs, seed, per_kind = UNITS, SEED + b" " + args.feature.encode(), args.count // 2
        wanted = {(file, number) for file, number, _ in lines[args.feature]}
        counted = [row for row in rows if (row[2], row[5]) in feature_codes[args.feature]]
    elif args.unit:
        dirs, seed, per_kind = [args.unit], SEED + b" " + args.unit.encode(), args.count // 2
        counted = [row for row in rows if Path(row[2]).parts[1] == args.unit]
    else:
        dirs, seed, per_kind = [u for u in UNITS if u not in OWN_DRAW], SEED, PER_KIND
        counted = [row for row in rows if Path(row[2]).parts[1] not in OWN_DRAW]
    if not args.feature:
        counted = [row for row in counted if (row[2], row[5]) not in outside]

    pool = {"control": [], "datapath": []}
    listed = set()
    found = [line for unit_dir in dirs for line in candidates(Path("rtl") / unit_dir)]
    if args.feature:
        found += shared_candidates()
    for unit, file, number, code in found:
        listed.add(file)
        mine = (file, number) in wanted if args.feature else (file, code) not in outside
        if mine and mutate(file, code) and (file, code) not in taken:
            pool[kind_of(code)].append(f"{unit}\t{file}\t{number}\t{code}")

    # A line outside every unit's file list has no unit test to run against
    if args.feature:
        untested = sorted(f"{file}:{number}" for file, number, code in lines[args.feature]
                          if file not in listed and mutate(file, code))
        if untested:
            sys.exit("draw: in no unit's file list: " + " ".join(untested))

    with tempfile.NamedTemporaryFile() as source:
        source.write(b"".join(hashlib.sha256(seed + bytes([i % 256, i // 256])).digest()
                              for i in range(4096)))
        source.flush()
        next_id = max((int(row[0]) for row in rows), default=0) + 1
        for kind in ("control", "datapath"):
            have = sum(row[4] == kind for row in counted)
            for entry in shuffled(pool[kind], source.name)[:max(per_kind - have, 0)]:
                unit, file, number, code = entry.split("\t")
                op, new = mutate(file, code)
                rows.append([str(next_id), unit, file, number, kind, code, new, f"unit/{unit}"])
                print(f"{next_id}: {file}:{number} {kind}, {op}", file=sys.stderr)
                next_id += 1

    TABLE.write_text("\n".join("\t".join(row) for row in [COLUMNS] + rows) + "\n")


if __name__ == "__main__":
    main()
