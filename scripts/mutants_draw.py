#!/usr/bin/env python3
# Mutant draw for the mutation table

import argparse
import csv
import hashlib
import os
import re
import shutil
import subprocess
import sys

from mutants_run import locate

UNITS = ["ingress", "sched", "cmp", "leafvec", "score", "decide", "egress", "regs"]
COLUMNS = ["id", "unit", "file", "line", "old", "new", "control", "test"]

# Lines that are declarations or structure and carry no logic to mutate
SKIP = re.compile(r"^\s*((module|endmodule|import|input|output|inout|parameter|localparam|typedef"
                  r"|logic|wire|reg|bit|int|integer|genvar|for|end|endcase|begin|default"
                  r"|function|endfunction|always|always_ff|always_comb|initial)\b|[`)(.]|//)")
CHECKS = re.compile(r"\b(assert|assume|cover)\b|\$(display|error|fatal|warning|info|stop|finish)")
RESET_IF = re.compile(r"\bif\s*\(\s*(!|~)\s*rst_ni\s*\)\s*begin\b")
ASSIGN_NB = re.compile(r"^\s*(?:[\w']+(?:\s*,\s*[\w']+)*\s*:(?!:)\s*)?([A-Za-z_][\w.]*(?:\s*\[[^\]]*\])*(?:\.[\w]+)*)\s*<=(?!=)")
ASSIGN_LHS = re.compile(r"^\s*(?:assign\s+)?([A-Za-z_][\w.]*)(?:\s*\[[^\]]*\])*(?:\.[\w]+)*\s*<?=(?!=)")
NB_BEFORE = re.compile(r"(?:^|[;:)]|\bbegin|\belse)\s*[A-Za-z_][\w.]*(?:\s*\[[^\]]*\])*"
                       r"(?:\.\w+)*\s*$")
CONTROL_NAME = re.compile(
    r"(^|_)(valid|ready|state|mode|busy|full|empty|grant|req|ack|en|enable|start|last|fire|drop"
    r"|fault|cancel|void|credit|pend|pending|active|count|ptr|head|tail|stall|hold|sel|claim"
    r"|commit|issue|done|err|error|wait|flag|ok|hit|push|pop|we|re)(_|$)")
OPERAND_END = r"(?<=[\w)\]}'])\s*"

# The fixed operator list: name, pattern, replacement
OPERATORS = [
    ("eq-to-ne", re.compile(r"(?<![=!<>])==(?!=)"), "!="),
    ("ne-to-eq", re.compile(r"!=(?!=)"), "=="),
    ("lt-to-le", re.compile(r"(?<![<])<(?![<=\-])"), "<="),
    ("le-to-lt", re.compile(r"(?<![<])<=(?!=)"), "<"),
    ("gt-to-ge", re.compile(r"(?<![>\-=])>(?![>=])"), ">="),
    ("ge-to-gt", re.compile(r"(?<![>])>=(?!=)"), ">"),
    ("land-to-lor", re.compile(r"&&"), "||"),
    ("lor-to-land", re.compile(r"\|\|"), "&&"),
    ("and-to-or", re.compile(OPERAND_END + r"(?<![&~])&(?![&=])"), " |"),
    ("or-to-and", re.compile(OPERAND_END + r"(?<![|~])\|(?![|=\->])"), " &"),
    ("add-to-sub", re.compile(OPERAND_END + r"(?<!\+)\+(?![+:=])"), " -"),
    ("sub-to-add", re.compile(OPERAND_END + r"(?<!-)-(?![-:=>])"), " +"),
    ("zero-to-one", re.compile(r"1'b0"), "1'b1"),
    ("one-to-zero", re.compile(r"1'b1"), "1'b0"),
    ("invert-condition", None, None),
    ("drop-reset-value", None, None),
]


def mask(code):
    # Blank string literals so that operators inside them are not seen
    return re.sub(r'"[^"]*"', lambda match: '"' + " " * (len(match.group(0)) - 2) + '"', code)


def split_comment(line):
    index = line.find("//")
    return (line, "") if index < 0 else (line[:index], line[index:])


def unit_files(root, unit):
    listing = os.path.join(root, "rtl", unit, f"{unit}.f")
    if not os.path.exists(listing):
        return []
    files = []
    with open(listing) as handle:
        for word in handle.read().split():
            if word.endswith(".sv") and os.path.basename(word).startswith("ud_"):
                files.append(word)
    return files


def faults_of(code, in_reset):
    # List every (operator, new code) that applies to one line
    faults = []
    masked = mask(code)
    assignment = ASSIGN_NB.match(masked)
    inside = []
    depth = 0
    for char in masked:
        depth += char == "["
        inside.append(depth > 0)
        depth -= char == "]" and depth > 0
    for name, pattern, replacement in OPERATORS:
        if name == "invert-condition":
            match = re.search(r"\bif\s*\(", masked)
            if match:
                depth = 0
                for index in range(match.end() - 1, len(masked)):
                    depth += {"(": 1, ")": -1}.get(masked[index], 0)
                    if depth == 0:
                        inner = code[match.end():index]
                        faults.append((name, code[:match.end()] + "!(" + inner + ")" + code[index:]))
                        break
            continue
        if name == "drop-reset-value":
            if in_reset and assignment and masked.rstrip().endswith(";"):
                faults.append((name, ";"))
            continue
        for match in pattern.finditer(masked):
            if name == "le-to-lt" and NB_BEFORE.search(masked[:match.start()]):
                continue
            # Keep widths and indices as they are
            if name in ("add-to-sub", "sub-to-add") and inside[match.end() - 1]:
                continue
            if name in ("lt-to-le", "gt-to-ge") and assignment and \
                    assignment.end() - 2 <= match.start() < assignment.end():
                continue
            faults.append((name, code[:match.start()] + replacement + code[match.end():]))
    return faults


def is_control(code):
    # Control is a decision: a condition, a compare or logical operator, or
    # a handshake, state or flag being assigned. The rest moves or computes data.
    masked = mask(code)
    if re.search(r"\b(if|case|casez|casex)\s*\(", masked) or "?" in masked:
        return True
    lhs = ASSIGN_LHS.match(masked)
    rhs = masked[lhs.end():] if lhs else masked
    if re.search(r"&&|\|\||[=!]=|(?<!<)<(?!<)|(?<![>\-=])>(?!>)|^\s*!", rhs):
        return True
    if not lhs:
        return False
    name = lhs.group(1).split(".")[-1]
    return bool(CONTROL_NAME.search(name) or re.search(r"(valid|ready)(_|$)", name))


def candidates(root, units):
    # Collect every line that has at least one fault
    found = []
    for unit in units:
        for path in unit_files(root, unit):
            with open(os.path.join(root, path)) as handle:
                lines = handle.read().split("\n")
            skip_depth = 0
            reset_depth = 0
            in_block_comment = False
            for number, line in enumerate(lines, 1):
                stripped = line.strip()
                if in_block_comment:
                    in_block_comment = "*/" not in stripped
                    continue
                if stripped.startswith("/*"):
                    in_block_comment = "*/" not in stripped
                    continue

                # Leave out assertion regions
                if re.match(r"`ifn?def\s+SYNTHESIS", stripped) or skip_depth and stripped.startswith("`if"):
                    skip_depth += 1
                    continue
                if skip_depth:
                    if stripped.startswith("`endif"):
                        skip_depth -= 1
                    continue

                code, _ = split_comment(line)
                masked = mask(code)
                in_reset = reset_depth > 0
                for token in re.findall(r"\b(?:begin|end)\b", masked) if reset_depth else []:
                    reset_depth += 1 if token == "begin" else -1
                    if reset_depth == 0:
                        break
                if RESET_IF.search(masked):
                    reset_depth = 1
                if not code.strip() or SKIP.match(code) and not re.match(r"^\s*end\s+else\s+if", code):
                    continue
                # Leave out checks, the reset branch itself and generate blocks
                if CHECKS.search(masked) or RESET_IF.search(masked) or \
                        re.search(r"\bbegin\s*:", masked):
                    continue
                faults = faults_of(code.rstrip(), in_reset)
                if faults:
                    found.append((unit, path, number, "yes" if is_control(code) else "no",
                                  line, faults))
    return found


def random_source(build, seed):
    path = os.path.join(build, "random-" + hashlib.sha256(seed.encode()).hexdigest()[:16])
    with open(path, "wb") as handle:
        for counter in range(1 << 12):
            handle.write(hashlib.sha256(f"{seed}:{counter}".encode()).digest())
    return path


def shuf(items, source, count=None):
    command = ["shuf", f"--random-source={source}"] + (["-n", str(count)] if count else [])
    result = subprocess.run(command, input="\n".join(items) + "\n", capture_output=True,
                            text=True, check=True)
    return [item for item in result.stdout.split("\n") if item]


def builds(root, build, path, number, new_line, rtl_list, top):
    # Elaborate a mutated copy of rtl/ with slang
    work = os.path.join(build, "check")
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(os.path.join(root, "rtl"), os.path.join(work, "rtl"))
    target = os.path.join(work, path)
    with open(target) as handle:
        lines = handle.read().split("\n")
    lines[number - 1] = new_line
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    result = subprocess.run(["slang", "-q", "-f", rtl_list, "--top", top], cwd=work,
                            capture_output=True, text=True)
    return result.returncode == 0


def current_line(root, row):
    # Follow a drawn line that edits have moved, so that it is not drawn again
    path = os.path.join(root, row["file"])
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        number, _ = locate(handle.read().split("\n"), row)
    return number


def catching_test(root, unit):
    if os.path.exists(os.path.join(root, "dv", "unit", unit, f"{unit}.mk")):
        return f"test-{unit}"
    return "test-top"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=".")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--build", default="build/mutants-draw")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="uppsala-dte")
    parser.add_argument("--add", action="store_true")
    parser.add_argument("--units", default=",".join(UNITS))
    parser.add_argument("--rtl-list", default="rtl/ud.f")
    parser.add_argument("--top", default="ud_top")
    parser.add_argument("--no-build-check", action="store_true")
    args = parser.parse_args()
    os.makedirs(args.build, exist_ok=True)
    table = os.path.join(args.root, args.table)

    # Read the rows already drawn
    rows = []
    if os.path.exists(table):
        with open(table, newline="") as handle:
            rows = list(csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE,
                                       escapechar="\\"))
    if rows and not args.add:
        print(f"mutants-draw: {table} already has {len(rows)} rows; the draw is done once. "
              "Use make mutants-add COUNT=n to add rows.")
        return 1
    used = {(row["file"], int(row["line"])) for row in rows}
    used |= {(row["file"], number) for row in rows if (number := current_line(args.root, row))}
    next_id = 1 + max((int(row["id"]) for row in rows), default=0)

    # Check that the unmutated design elaborates
    if not args.no_build_check:
        print("mutants-draw: checking that the design elaborates in slang")
        result = subprocess.run(["slang", "-q", "-f", args.rtl_list, "--top", args.top],
                                cwd=args.root, capture_output=True, text=True)
        if result.returncode != 0:
            print(result.stdout[-2000:] + result.stderr[-2000:])
            print("mutants-draw: the design does not elaborate, so no mutant can be checked")
            return 1

    # Shuffle every candidate line once
    units = [unit for unit in args.units.split(",") if unit]
    found = candidates(args.root, units)
    by_key = {f"{path}:{number}": (unit, path, number, control, line, faults)
              for unit, path, number, control, line, faults in found if (path, number) not in used}
    controls = sum(1 for item in by_key.values() if item[3] == "yes")
    print(f"mutants-draw: {len(by_key)} candidate lines in {len(units)} units, "
          f"{controls} of them control")
    seed = f"{args.seed}:{len(rows)}"
    order = shuf(sorted(by_key), random_source(args.build, seed))

    # Walk the order until each half is full
    want = {"yes": args.count // 2, "no": args.count - args.count // 2}
    taken = {"yes": 0, "no": 0}
    new_rows = []
    for key in order:
        if taken == want:
            break
        unit, path, number, control, line, faults = by_key[key]
        if taken[control] == want[control]:
            continue
        choices = [f"{index}" for index in range(len(faults))]
        pick = int(shuf(choices, random_source(args.build, f"{seed}:{key}"), 1)[0])
        operator, new_code = faults[pick]
        indent = line[:len(line) - len(line.lstrip())]
        code, comment = split_comment(line)
        new_line = new_code if operator != "drop-reset-value" else indent + ";"
        if not args.no_build_check and not builds(args.root, args.build, path, number, new_line,
                                                        args.rtl_list, args.top):
            print(f"mutants-draw: {path}:{number} {operator} does not elaborate, next line")
            continue
        row = {
            "id": str(next_id), "unit": unit, "file": path, "line": str(number),
            "old": code.strip(), "new": new_line.strip(), "control": control,
            "test": catching_test(args.root, unit),
        }
        new_rows.append(row)
        next_id += 1
        taken[control] += 1
        print(f"mutants-draw: {row['id']:>3} {unit:8} {path}:{number} {operator} "
              f"control={control}")
    if taken != want:
        print(f"mutants-draw: only {taken['yes']} control and {taken['no']} other lines found")
        return 1

    # Append the rows
    os.makedirs(os.path.dirname(table), exist_ok=True)
    write_header = not rows and (not os.path.exists(table) or os.path.getsize(table) == 0)
    with open(table, "a", newline="") as handle:
        writer = csv.DictWriter(handle, COLUMNS, delimiter="\t", lineterminator="\n",
                                quoting=csv.QUOTE_NONE, escapechar="\\")
        if write_header:
            writer.writeheader()
        writer.writerows(new_rows)
    print(f"mutants-draw: {len(new_rows)} rows added to {table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
